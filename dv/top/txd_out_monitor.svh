// Packet and event output monitor

class txd_out_monitor;

  virtual txd_axis_if #(512, 64, 64) pkt_vif;
  virtual txd_axis_if #(128, 1, 1) ev_vif;
  txd_scoreboard sb;

  // A stall of up to stall_len_max cycles starts with this chance each cycle
  int unsigned pkt_stall_pct = 0;
  int unsigned ev_stall_pct = 0;
  int unsigned stall_len_max = 8;

  // Progress and measurement hooks
  longint unsigned events_seen;
  longint unsigned packets_seen;
  longint unsigned beats_seen;
  longint unsigned last_output;
  longint now;

  int unsigned pkt_stall;
  int unsigned ev_stall;
  byte bytes[$];
  logic [63:0] first_user;
  int unsigned beats;
  bit short_beat;
  longint unsigned first_cycle;

  function new(virtual txd_axis_if #(512, 64, 64) pkt_vif, virtual txd_axis_if #(128, 1, 1) ev_vif);
    this.pkt_vif = pkt_vif;
    this.ev_vif = ev_vif;
  endfunction

  function void clear();
    bytes.delete();
    beats = 0;
    short_beat = 1'b0;
    pkt_stall = 0;
    ev_stall = 0;
  endfunction

  function bit keep_contiguous(logic [63:0] keep);
    logic [64:0] sum = {1'b0, keep} + 65'd1;
    return (sum & {1'b0, keep}) == 0;
  endfunction

  function void take_beat();
    logic [63:0] keep = pkt_vif.keep;
    if ($isunknown({pkt_vif.keep, pkt_vif.last, pkt_vif.user})) begin
      tb_error("packet output: TKEEP, TLAST or TUSER unknown");
    end
    if (beats == 0) begin
      first_user = pkt_vif.user;
      first_cycle = now;
      sb.packet_started(pkt_vif.user);
    end else if (pkt_vif.user !== first_user) begin
      tb_error($sformatf("packet output: TUSER changed within a packet (0x%h then 0x%h)", first_user,
                         pkt_vif.user));
    end
    if (!keep_contiguous(keep)) begin
      tb_error($sformatf("packet output: TKEEP 0x%h not contiguous from bit 0", keep));
    end
    if (short_beat) tb_error("packet output: a partial beat before TLAST");
    if (keep != '1) short_beat = 1'b1;
    for (int b = 0; b < 64; b++) begin
      if (keep[b]) bytes.push_back(byte'(pkt_vif.data[8*b+:8]));
    end
    beats++;
    beats_seen++;
    if (pkt_vif.last) begin
      packets_seen++;
      sb.packet_released(first_user, bytes, beats, first_cycle);
      bytes.delete();
      beats = 0;
      short_beat = 1'b0;
    end
  endfunction

  task run();
    pkt_vif.ready <= 1'b0;
    ev_vif.ready <= 1'b0;
    forever begin
      @(posedge pkt_vif.clk);
      now++;
      if (!pkt_vif.rst_n) begin
        clear();
        pkt_vif.ready <= 1'b0;
        ev_vif.ready <= 1'b0;
        continue;
      end

      // Take events before packets of the same cycle
      if (ev_vif.valid && ev_vif.ready) begin
        events_seen++;
        last_output = now;
        if ($isunknown(ev_vif.data)) tb_error("event output: TDATA unknown");
        sb.event_seen(ev_vif.data);
      end
      if (pkt_vif.valid && pkt_vif.ready) begin
        last_output = now;
        take_beat();
      end

      // Draw the next stalls
      if (pkt_stall > 0) pkt_stall--;
      else if (pkt_stall_pct > 0 && $urandom_range(99) < pkt_stall_pct)
        pkt_stall = $urandom_range(stall_len_max, 1);
      if (ev_stall > 0) ev_stall--;
      else if (ev_stall_pct > 0 && $urandom_range(99) < ev_stall_pct)
        ev_stall = $urandom_range(stall_len_max, 1);
      pkt_vif.ready <= pkt_stall == 0;
      ev_vif.ready <= ev_stall == 0;
    end
  endtask

endclass
