// Reference model of the order-ID operation contract and the port drivers
package oid_tb_pkg;
  import ldw_pkg::*;
  import ldw_oid_pkg::*;

  localparam int PORT_UPD = 0;
  localparam int PORT_PRG = 1;
  localparam int MAX_ERRORS_SHOWN = 20;

  typedef logic [OID_KEY_W-1:0] key_bits_t;

  function automatic string op_name(oid_op_e op);
    case (op)
      OID_INSERT: return "INSERT";
      OID_LOOKUP: return "LOOKUP";
      OID_SET_HANDLE: return "SET_HANDLE";
      default: return "DELETE";
    endcase
  endfunction

  function automatic string status_name(oid_status_e status);
    case (status)
      OID_OK: return "OK";
      OID_DUPLICATE: return "DUPLICATE";
      OID_FULL: return "FULL";
      OID_NOT_FOUND: return "NOT_FOUND";
      OID_FAULT: return "FAULT";
      default: return "?";
    endcase
  endfunction

  function automatic handle_t random_handle();
    handle_t handle;
    handle.valid  = 1'b1;
    handle.bucket = bucket_t'($urandom());
    handle.slot   = slot_t'($urandom());
    return handle;
  endfunction

  // Contract model: one table of live keys and their handles
  class oid_model;
    handle_t table_[key_bits_t];

    function void clear();
      table_.delete();
    endfunction

    function int size();
      return table_.num();
    endfunction

    function bit present(oid_key_t key);
      return table_.exists(key);
    endfunction

    function handle_t handle_of(oid_key_t key);
      return table_[key];
    endfunction

    // Applies one operation and returns the expected status and handle
    function void apply(oid_op_e op, oid_key_t key, handle_t handle, output oid_status_e status,
                        output handle_t rsp_handle, output bit check_handle);
      status = OID_OK;
      rsp_handle = '0;
      check_handle = 1'b0;
      case (op)
        OID_INSERT: begin
          if (table_.exists(key)) begin
            status = OID_DUPLICATE;
            rsp_handle = table_[key];
            check_handle = 1'b1;
          end else begin
            handle_t stored;
            stored = handle;
            stored.valid = 1'b0;
            table_[key] = stored;
          end
        end
        OID_LOOKUP: begin
          if (table_.exists(key)) begin
            rsp_handle   = table_[key];
            check_handle = 1'b1;
          end else begin
            status = OID_NOT_FOUND;
          end
        end
        OID_SET_HANDLE: begin
          if (table_.exists(key)) begin
            table_[key] = handle;
          end else begin
            status = OID_NOT_FOUND;
          end
        end
        default: begin
          if (table_.exists(key) && table_[key] == handle) begin
            table_.delete(key);
          end else begin
            status = OID_NOT_FOUND;
          end
        end
      endcase
    endfunction

    // Queued delete, same match rule and no response
    function void apply_queued(oid_key_t key, handle_t handle);
      if (table_.exists(key) && table_[key] == handle) begin
        table_.delete(key);
      end
    endfunction
  endclass

  // One operation to send, with the expectation filled in at acceptance
  typedef struct {
    oid_op_e     op;
    oid_key_t    key;
    handle_t     handle;
    int          pool_index;
    bit          expect_fault;
    tag_t        tag;
    oid_status_e status;
    handle_t     rsp_handle;
    bit          check_handle;
  } oid_item_t;

  typedef struct {
    oid_delete_row_t row;
    int              pool_index[SLOT_COUNT];
  } del_item_t;

  localparam int KEY_IDLE = 0;
  localparam int KEY_BUSY = 1;
  localparam int KEY_QUEUED = 2;

  class oid_env;
    virtual oid_tb_if vif;
    oid_model         model;

    // Stimulus queues and the transfers in progress
    oid_item_t        to_send        [2] [$];
    oid_item_t        expected       [2] [$];
    del_item_t        del_to_send    [2] [$];
    bit               offering       [2];
    oid_item_t        offered        [2];
    bit               del_offering   [2];
    del_item_t        del_offered    [2];
    tag_t             next_tag       [2];

    // Random traffic
    bit               random_on;
    int               p_req          [2];
    int               p_del          [2];
    int               p_rsp_ready    [2];
    int               p_gap;
    int               w_insert;
    int               w_lookup;
    int               w_set_handle;
    oid_key_t         pool           [$];
    int               pool_state     [$];

    // Capacity rule: FULL is accepted only with at least this many live keys
    int               full_floor;
    int               full_count;

    // Statistics and results
    longint           cycles;
    longint           accepted;
    longint           deletes_pushed;
    int               errors;
    ecc_event_t       events         [$];

    function new(virtual oid_tb_if vif);
      this.vif = vif;
      model = new();
      full_floor = -1;
      p_gap = 0;
      w_insert = 35;
      w_lookup = 20;
      w_set_handle = 15;
      for (int p = 0; p < 2; p++) begin
        p_req[p] = 0;
        p_del[p] = 0;
        p_rsp_ready[p] = 100;
      end
      reset_state();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MAX_ERRORS_SHOWN) begin
        $display("ERROR [%0t] %s", $time, text);
      end
    endfunction

    // Everything in flight is lost with a reset
    function void reset_state();
      model.clear();
      for (int p = 0; p < 2; p++) begin
        to_send[p].delete();
        expected[p].delete();
        del_to_send[p].delete();
        offering[p] = 1'b0;
        del_offering[p] = 1'b0;
        next_tag[p] = '0;
      end
      foreach (pool_state[i]) pool_state[i] = KEY_IDLE;
      random_on  = 1'b0;
      full_count = 0;
      events.delete();
    endfunction

    function void drive_idle();
      vif.req_valid = '0;
      vif.req = '0;
      vif.rsp_ready = '0;
      vif.del_valid = '0;
      vif.del_row = '0;
    endfunction

    function void make_pool(int keys, int instruments, int instrument_base);
      pool.delete();
      pool_state.delete();
      for (int i = 0; i < keys; i++) begin
        oid_key_t key;
        key.instrument = instr_t'(instrument_base + ($urandom() % instruments));
        key.order_id   = {$urandom(), $urandom()};
        pool.push_back(key);
        pool_state.push_back(KEY_IDLE);
      end
    endfunction

    function bit idle();
      for (int p = 0; p < 2; p++) begin
        if (to_send[p].size() != 0 || expected[p].size() != 0 || offering[p] ||
            del_to_send[p].size() != 0 || del_offering[p]) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function void send(int port, oid_op_e op, oid_key_t key, handle_t handle,
                       bit expect_fault = 1'b0);
      oid_item_t item;
      item.op = op;
      item.key = key;
      item.handle = handle;
      item.pool_index = -1;
      item.expect_fault = expect_fault;
      to_send[port].push_back(item);
    endfunction

    function void send_delete_row(int port, oid_delete_row_t row);
      del_item_t item;
      item.row = row;
      for (int s = 0; s < SLOT_COUNT; s++) item.pool_index[s] = -1;
      del_to_send[port].push_back(item);
    endfunction

    // Random stimulus from the key pool. A key has one operation in flight
    // at most, and after a queued delete only an insert or a lookup, which
    // the server orders behind the delete.
    function void generate_op(int port);
      int index;
      oid_item_t item;
      int pick;
      if (pool.size() == 0) return;
      index = $urandom() % pool.size();
      if (pool_state[index] == KEY_BUSY) return;
      item.key = pool[index];
      item.pool_index = index;
      item.expect_fault = 1'b0;
      item.handle = random_handle();
      pick = $urandom() % 100;
      if (pool_state[index] == KEY_QUEUED) begin
        item.op = (pick < 60) ? OID_INSERT : OID_LOOKUP;
      end else if (pick < w_insert) begin
        item.op = OID_INSERT;
      end else if (pick < w_insert + w_lookup) begin
        item.op = OID_LOOKUP;
      end else if (pick < w_insert + w_lookup + w_set_handle) begin
        item.op = OID_SET_HANDLE;
      end else begin
        item.op = OID_DELETE;
        if (model.present(item.key) && ($urandom() % 100) < 80) begin
          item.handle = model.handle_of(item.key);
        end
      end
      pool_state[index] = KEY_BUSY;
      to_send[port].push_back(item);
    endfunction

    function void generate_delete_row(int port);
      del_item_t item;
      item.row = '0;
      for (int s = 0; s < SLOT_COUNT; s++) begin
        int index;
        item.pool_index[s] = -1;
        if (pool.size() != 0 && ($urandom() % 100) < 80) begin
          index = $urandom() % pool.size();
          if (pool_state[index] != KEY_BUSY) begin
            item.row[s].valid = 1'b1;
            item.row[s].instrument = pool[index].instrument;
            item.row[s].order_id = pool[index].order_id;
            item.row[s].handle = random_handle();
            if (model.present(pool[index]) && ($urandom() % 100) < 90) begin
              item.row[s].handle = model.handle_of(pool[index]);
            end
            item.pool_index[s] = index;
            pool_state[index]  = KEY_BUSY;
          end
        end
      end
      del_to_send[port].push_back(item);
    endfunction

    // Called once per cycle between rising edges: account for the transfers
    // of the last edge, then drive the next cycle
    function void step();
      cycles++;

      if (vif.ecc_seen) begin
        events.push_back(vif.ecc_event);
      end

      for (int p = 0; p < 2; p++) begin
        // Delete rows
        if (vif.del_fire[p]) begin
          for (int s = 0; s < SLOT_COUNT; s++) begin
            if (del_offered[p].row[s].valid) begin
              model.apply_queued({del_offered[p].row[s].instrument, del_offered[p].row[s].order_id},
                                 del_offered[p].row[s].handle);
              deletes_pushed++;
            end
            if (del_offered[p].pool_index[s] >= 0) begin
              pool_state[del_offered[p].pool_index[s]] = KEY_QUEUED;
            end
          end
          del_offering[p] = 1'b0;
        end

        // Requests
        if (vif.req_fire[p]) begin
          oid_item_t item;
          item = offered[p];
          if (item.expect_fault) begin
            item.status = OID_FAULT;
            item.rsp_handle = '0;
            item.check_handle = 1'b0;
          end else begin
            model.apply(item.op, item.key, item.handle, item.status, item.rsp_handle,
                        item.check_handle);
          end
          expected[p].push_back(item);
          offering[p] = 1'b0;
          accepted++;
        end

        // Responses
        if (vif.rsp_fire[p]) begin
          if (expected[p].size() == 0) begin
            error($sformatf("port %0d: response with nothing outstanding", p));
          end else begin
            oid_item_t item;
            oid_rsp_t  rsp;
            item = expected[p].pop_front();
            rsp  = vif.rsp_seen[p];
            if (rsp.status == OID_FULL && item.status == OID_OK && item.op == OID_INSERT &&
                full_floor >= 0 && model.size() - 1 >= full_floor) begin
              // Capacity reject: the table is unchanged
              model.table_.delete(item.key);
              full_count++;
            end else if (rsp.tag != item.tag || rsp.status != item.status ||
                         (item.check_handle && rsp.handle != item.rsp_handle)) begin
              error($sformatf(
                    "port %0d %s key %0d/%016h: got tag %0d %s handle %05h, expected tag %0d %s handle %05h",
                    p,
                    op_name(
                        item.op
                    ),
                    item.key.instrument,
                    item.key.order_id,
                    rsp.tag,
                    status_name(
                        rsp.status
                    ),
                    rsp.handle,
                    item.tag,
                    status_name(
                        item.status
                    ),
                    item.rsp_handle
                    ));
            end
            if (item.pool_index >= 0) begin
              pool_state[item.pool_index] = KEY_IDLE;
            end
          end
        end

        // Next request
        if (random_on && to_send[p].size() == 0 && !offering[p] &&
            ($urandom() % 100) < p_req[p]) begin
          generate_op(p);
        end
        if (!offering[p] && to_send[p].size() != 0 && ($urandom() % 100) >= p_gap) begin
          offered[p] = to_send[p].pop_front();
          offered[p].tag = next_tag[p];
          next_tag[p] = next_tag[p] + 1'b1;
          offering[p] = 1'b1;
        end
        vif.req_valid[p] = offering[p];
        vif.req[p] = offering[p] ?
        '{
            op: offered[p].op,
            tag: offered[p].tag,
            instrument: offered[p].key.instrument,
            order_id: offered[p].key.order_id,
            handle: offered[p].handle
        }
        : '0;
        vif.rsp_ready[p] = ($urandom() % 100) < p_rsp_ready[p];

        // Next delete row
        if (random_on && del_to_send[p].size() == 0 && !del_offering[p] &&
            ($urandom() % 100) < p_del[p]) begin
          generate_delete_row(p);
        end
        if (!del_offering[p] && del_to_send[p].size() != 0) begin
          del_offered[p]  = del_to_send[p].pop_front();
          del_offering[p] = 1'b1;
        end
        vif.del_valid[p] = del_offering[p];
        vif.del_row[p]   = del_offering[p] ? del_offered[p].row : '0;
      end
    endfunction
  endclass

endpackage
