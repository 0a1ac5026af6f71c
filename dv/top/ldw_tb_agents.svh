// Stream agents: ingress driver and the two egress monitors
//
// Every agent drives on the falling edge and samples on the rising edge, so
// a handshake is the pair of values held just before the rising edge.

class ldw_ingress_driver;
  virtual ldw_tb_axis_if vif;
  virtual ldw_tb_ctrl_if ctrl;

  ldw_msg                pending         [$];
  ldw_msg                accepted        [$];
  ldw_msg                lost            [$];

  // Pacing: a random idle gap per message, or a fixed start period
  int                    gap_min              = 0;
  int                    gap_max              = 0;
  int                    period               = 0;
  int                    beat_gap_percent     = 0;

  longint                stall_cycles;
  longint                beats_taken;
  longint                taken_in_reset;
  longint                last_beat_cycle;

  ldw_msg                current;
  msg_beat_t             beats           [$];
  int                    beats_done;
  int                    gap_left;
  longint                next_start;

  function new(virtual ldw_tb_axis_if vif, virtual ldw_tb_ctrl_if ctrl);
    this.vif  = vif;
    this.ctrl = ctrl;
  endfunction

  function void push(ldw_msg m);
    pending.push_back(m);
  endfunction

  function bit busy();
    return current != null || pending.size() != 0;
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tkeep  = '0;
    vif.tdata  = '0;
  endfunction

  function void drive_beat(msg_beat_t beat);
    vif.tdata  = {384'b0, beat.tdata};
    vif.tkeep  = {48'b0, beat.tkeep};
    vif.tlast  = beat.tlast;
    vif.tvalid = 1'b1;
  endfunction

  task run();
    bit     fired;
    longint fire_cycle;

    drive_idle();
    forever begin
      @(posedge vif.clk);
      fired      = vif.tvalid && vif.tready;
      fire_cycle = ctrl.cycle;
      if (vif.tvalid && !vif.tready && vif.rst_n) stall_cycles++;
      if (fired && !vif.rst_n) taken_in_reset++;

      @(negedge vif.clk);

      // A message cut by reset after some of its beats were taken is lost
      if (!vif.rst_n && current != null && beats_done > 0) begin
        lost.push_back(current);
        current = null;
        beats.delete();
        drive_idle();
        continue;
      end

      if (fired && vif.rst_n) begin
        beats_taken++;
        last_beat_cycle = fire_cycle;
        void'(beats.pop_front());
        beats_done++;
        if (beats.size() == 0) begin
          current.accept_cycle = fire_cycle;
          accepted.push_back(current);
          current = null;
        end
      end

      // Valid stays up until the beat is taken
      if (vif.tvalid && !fired) continue;

      if (current != null) begin
        if ($urandom_range(99) < beat_gap_percent) drive_idle();
        else drive_beat(beats[0]);
        continue;
      end

      if (gap_left > 0) begin
        gap_left--;
        drive_idle();
        continue;
      end

      if (pending.size() == 0 || (period > 0 && ctrl.cycle < next_start)) begin
        drive_idle();
        continue;
      end

      current = pending.pop_front();
      beats.delete();
      current.beats(beats);
      beats_done = 0;
      if (period > 0) next_start = ctrl.cycle + period;
      gap_left = current.gap_before;
      if (period == 0 && gap_max > 0) gap_left += $urandom_range(gap_max, gap_min);
      if (gap_left > 0) begin
        gap_left--;
        drive_idle();
      end else begin
        drive_beat(beats[0]);
      end
    end
  endtask
endclass

// Ready pattern shared by both egress monitors
class ldw_ready_pattern;
  int ready_percent = 100;
  int stall_permille = 0;
  int stall_max = 0;
  int stall_left;

  function bit next();
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (stall_permille > 0 && $urandom_range(999) < stall_permille) begin
      stall_left = $urandom_range(stall_max);
      return 1'b0;
    end
    return $urandom_range(99) < ready_percent;
  endfunction

  function void set(int ready_percent, int stall_permille = 0, int stall_max = 0);
    this.ready_percent  = ready_percent;
    this.stall_permille = stall_permille;
    this.stall_max      = stall_max;
    stall_left          = 0;
  endfunction
endclass

class ldw_report_monitor;
  virtual ldw_tb_axis_if vif;
  virtual ldw_tb_ctrl_if ctrl;
  ldw_ready_pattern      ready;
  ldw_record             seen            [$];
  string                 protocol_errors [$];
  longint                beats;
  longint                records;
  longint                last_beat_cycle;

  function new(virtual ldw_tb_axis_if vif, virtual ldw_tb_ctrl_if ctrl);
    this.vif  = vif;
    this.ctrl = ctrl;
    ready     = new();
  endfunction

  function void take(bit [255:0] bytes);
    ldw_record r = new();
    r.unpack(bytes);
    r.seen_cycle = ctrl.cycle;
    seen.push_back(r);
    records++;
  endfunction

  // A test can stop on an assertion before the verdict, so the first
  // changed beat is also printed at once, record by record
  function void changed_beat(bit [511:0] held_data, bit [63:0] held_keep, bit held_last);
    string     text = $sformatf("cycle %0d: report beat changed before it was taken", ctrl.cycle);
    ldw_record held_low = new();
    ldw_record held_high = new();
    ldw_record now_low = new();
    ldw_record now_high = new();
    if (protocol_errors.size() == 0) begin
      held_low.unpack(held_data[255:0]);
      held_high.unpack(held_data[511:256]);
      now_low.unpack(vif.tdata[255:0]);
      now_high.unpack(vif.tdata[511:256]);
      $display("ERROR: %s", text);
      $display("  held: tkeep %016h tlast %0d\n    %s\n    %s", held_keep, held_last,
               held_low.describe(), held_high.describe());
      $display("  now:  tvalid %0d tkeep %016h tlast %0d\n    %s\n    %s", vif.tvalid, vif.tkeep,
               vif.tlast, now_low.describe(), now_high.describe());
    end
    protocol_errors.push_back(text);
  endfunction

  task run();
    bit         held;
    bit [511:0] held_data;
    bit [ 63:0] held_keep;
    bit         held_last;

    vif.tready = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        held = 1'b0;
      end else begin
        if (held && (!vif.tvalid || vif.tdata != held_data || vif.tkeep != held_keep ||
                     vif.tlast != held_last))
          changed_beat(held_data, held_keep, held_last);
        if (vif.tvalid && vif.tready) begin
          beats++;
          last_beat_cycle = ctrl.cycle;
          if (!vif.tlast)
            protocol_errors.push_back($sformatf("cycle %0d: report beat without tlast", ctrl.cycle
                                      ));
          if (vif.tkeep == '1) begin
            take(vif.tdata[255:0]);
            take(vif.tdata[511:256]);
          end else if (vif.tkeep == 64'h0000_0000_ffff_ffff) begin
            take(vif.tdata[255:0]);
          end else begin
            protocol_errors.push_back($sformatf(
                                      "cycle %0d: report tkeep %016h", ctrl.cycle, vif.tkeep));
          end
        end
        held      = vif.tvalid && !vif.tready;
        held_data = vif.tdata;
        held_keep = vif.tkeep;
        held_last = vif.tlast;
      end
      @(negedge vif.clk);
      vif.tready = ready.next();
    end
  endtask
endclass

class ldw_delta_monitor;
  virtual ldw_tb_axis_if vif;
  virtual ldw_tb_ctrl_if ctrl;
  ldw_ready_pattern      ready;
  ldw_delta              seen           [$];
  string                 protocol_errors[$];
  longint                beats;

  function new(virtual ldw_tb_axis_if vif, virtual ldw_tb_ctrl_if ctrl);
    this.vif  = vif;
    this.ctrl = ctrl;
    ready     = new();
  endfunction

  task run();
    bit               held;
    bit       [127:0] held_data;
    ldw_delta         d;

    vif.tready = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        held = 1'b0;
      end else begin
        if (held && (!vif.tvalid || vif.tdata[127:0] != held_data))
          protocol_errors.push_back(
              $sformatf("cycle %0d: delta beat changed before it was taken", ctrl.cycle));
        if (vif.tvalid && vif.tready) begin
          beats++;
          if (!vif.tlast)
            protocol_errors.push_back($sformatf("cycle %0d: delta beat without tlast", ctrl.cycle));
          d = new();
          d.unpack(vif.tdata[127:0]);
          d.seen_cycle = ctrl.cycle;
          seen.push_back(d);
        end
        held      = vif.tvalid && !vif.tready;
        held_data = vif.tdata[127:0];
      end
      @(negedge vif.clk);
      vif.tready = ready.next();
    end
  endtask
endclass
