// Top-level tests of covered orders

// Adds that reuse the order ID of a covered order, at that order's level,
// resting there or sweeping it, on both sides
class ldw_test_covered_reuse extends ldw_test;
  function new(ldw_env env);
    super.new(env, "covered_reuse");
  endfunction

  function bit [7:0] side_of(int c, bit [7:0] side);
    return 8'(side ^ 8'(c % 2));
  endfunction

  function bit [31:0] price_of(int c, int price);
    return 32'(c % 2 ? 300 - price : price);
  endfunction

  task body();
    for (int c = 0; c < 8; c++) begin
      bit [7:0] i = 8'(c);
      env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 5, 1));
      env.send(builder.add(i, 2, side_of(c, SIDE_BUY), price_of(c, 100), 7, 2));
      env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 110), 4, 1));
      env.send(builder.add(i, 4, side_of(c, SIDE_SELL), price_of(c, 110), 6, 2));
      env.send(builder.add(i, 5, side_of(c, SIDE_SELL), price_of(c, 112), 3, 1));
    end
    env.settle();

    // Right behind the mass cancel, before the background removal can get there
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 1));
    for (int c = 0; c < 8; c++) begin
      bit [7:0] i = 8'(c);
      case (c / 2)
        0: begin
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 3, 3));
          env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 110), 2, 3));
        end
        1: begin
          env.send(builder.add(i, 3, side_of(c, SIDE_BUY), price_of(c, 110), 4, 3));
          env.send(builder.add(i, 1, side_of(c, SIDE_SELL), price_of(c, 100), 9, 3));
        end
        2: begin
          env.send(builder.add(i, 5, side_of(c, SIDE_BUY), price_of(c, 112), 20, 3));
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 101), 2, 3));
        end
        default: begin
          env.send(builder.add(i, 3, side_of(c, SIDE_SELL), price_of(c, 111), 2, 3));
          env.send(builder.add(i, 5, side_of(c, SIDE_SELL), price_of(c, 112), 2, 3, OT_POST_ONLY));
          env.send(builder.add(i, 1, side_of(c, SIDE_BUY), price_of(c, 100), 1, 3, OT_IOC));
        end
      endcase
    end
    env.settle();
    env.check_counters();
  endtask
endclass

// More covered orders at one level than a search over all subsets could try
class ldw_test_covered_many extends ldw_test;
  function new(ldw_env env);
    super.new(env, "covered_many");
  endfunction

  // The subset search must refuse a delta that no subset explains
  function void check_search();
    bit [40:0] k = level_key(8'(env.instr_count - 1), 1'b1, 32'd2000);
    ldw_quantity_list list = new();
    for (int i = 0; i < 40; i++) begin
      list.items.push_back(32'(2 + 2 * (i % 5)));
      list.covered_by.push_back(0);
    end
    env.sb.covered[k] = list;
    if (!env.sb.subset_matches(k, 40, 240, 1, 1'b0))
      env.error("subset search misses all 40 covered orders");
    if (!env.sb.subset_matches(k, 17, 100, 1, 1'b0))
      env.error("subset search misses 17 of 40 covered orders");
    if (env.sb.subset_matches(k, 17, 101, 1, 1'b0))
      env.error("subset search takes an odd total from even quantities");
    if (env.sb.subset_matches(k, 41, 242, 1, 1'b0))
      env.error("subset search takes more orders than are covered");
    env.sb.covered.delete(k);
    env.sb.widest_search = 0;
  endfunction

  task body();
    check_search();

    for (int c = 0; c < 4; c++) begin
      bit [7:0] i = 8'(c);
      for (int n = 0; n < 24 + 8 * c; n++)
      env.send(builder.add(i, 64'(100 + n), SIDE_SELL, 500, 32'(1 + n % 7), 5));
      for (int n = 0; n < 3; n++) env.send(builder.add(i, 64'(200 + n), SIDE_SELL, 500, 4, 6));
      env.send(builder.add(i, 210, SIDE_SELL, 501, 9, 5));
    end
    env.settle();

    // Every message right behind the mass cancel meets the crowded level
    env.send(builder.mass_cancel(0, SCOPE_PARTICIPANT, 5));
    for (int c = 0; c < 4; c++) begin
      bit [7:0] i = 8'(c);
      env.send(builder.add(i, 300, SIDE_SELL, 500, 2, 7));
      env.send(builder.modify(i, 201, 500, 3));
      env.send(builder.add(i, 301, SIDE_BUY, 500, 5, 8));
      env.send(builder.add(i, 302, SIDE_SELL, 500, 1, 7));
      env.send(builder.cancel(i, 200));
    end
    env.settle();
    env.check_counters();
    $display("covered_many: up to %0d covered orders in one subset search", env.sb.widest_search);
    if (!env.loopback && env.sb.widest_search <= 16)
      env.error("no delta met more than 16 covered orders");
  endtask
endclass

function automatic ldw_test make_storage_test(string name, ldw_env env);
  ldw_test_covered_reuse covered_reuse;
  ldw_test_covered_many  covered_many;
  case (name)
    "covered_reuse": begin
      covered_reuse = new(env);
      return covered_reuse;
    end
    "covered_many": begin
      covered_many = new(env);
      return covered_many;
    end
    default: return null;
  endcase
endfunction
