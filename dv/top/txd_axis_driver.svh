// Packet input driver

typedef class txd_scoreboard;

class txd_axis_driver;

  virtual txd_axis_if #(512, 64, 28) vif;
  txd_scoreboard sb;
  txd_seg queue[$];
  int unsigned gap_pct = 20;
  int unsigned gap_max = 4;
  bit garbage_tuser = 1'b1;

  // Progress and measurement hooks
  longint unsigned segments_sent;
  longint unsigned bytes_sent;
  longint unsigned beats_sent;
  longint unsigned stall_cycles;
  longint unsigned last_accept;
  longint unsigned first_ready_cycle;
  bit ready_seen;
  longint now;

  txd_seg current;
  int unsigned beat;
  int unsigned gap;
  int unsigned hole;
  longint unsigned malformed_sent;

  function new(virtual txd_axis_if #(512, 64, 28) vif);
    this.vif = vif;
  endfunction

  function bit busy();
    return current != null || queue.size() > 0;
  endfunction

  function int unsigned beats_of(txd_seg seg);
    if (seg.keep_masks.size() > 0) return seg.keep_masks.size();
    return seg.length() == 0 ? 1 : (seg.length() + 63) / 64;
  endfunction

  // Build one beat of the current segment
  function void drive_beat();
    logic [511:0] data;
    logic [63:0] keep;
    int unsigned base = beat * 64;
    int unsigned total = beats_of(current);
    if (current.keep_masks.size() > 0) begin
      drive_masked_beat();
      return;
    end
    for (int b = 0; b < 64; b++) begin
      if (base + b < current.length()) begin
        data[8*b+:8] = current.payload[base+b];
        keep[b] = 1'b1;
      end else begin
        data[8*b+:8] = 8'($urandom_range(255));
        keep[b] = 1'b0;
      end
    end
    // Punch a hole below the top byte, which keeps every byte as received
    if (current.malformed && beat == 0) begin
      if (current.length() < 2) begin
        tb_error({"cannot send a malformed segment of under 2 bytes: ", current.describe()});
      end else begin
        hole = $urandom_range((current.length() < 64 ? current.length() : 64) - 2);
        keep[hole] = 1'b0;
      end
    end
    vif.valid <= 1'b1;
    vif.data <= data;
    vif.keep <= keep;
    vif.last <= beat == total - 1;
    vif.user <= (beat == 0 || !garbage_tuser) ? current.tuser() : 28'($urandom());
  endfunction

  // Lay the kept bytes out over the beats of the given masks, holes included
  function void drive_masked_beat();
    logic [511:0] data;
    logic [63:0] keep = current.keep_masks[beat];
    int unsigned base = 0;
    int top = -1;
    for (int k = 0; k < beat; k++) begin
      for (int b = 0; b < 64; b++) if (current.keep_masks[k][b]) top = b;
      base += top + 1;
      top = -1;
    end
    for (int b = 0; b < 64; b++) if (keep[b]) top = b;
    for (int b = 0; b < 64; b++) begin
      data[8*b+:8] = b <= top ? current.payload[base+b] : 8'($urandom_range(255));
    end
    vif.valid <= 1'b1;
    vif.data <= data;
    vif.keep <= keep;
    vif.last <= beat == current.keep_masks.size() - 1;
    vif.user <= (beat == 0 || !garbage_tuser) ? current.tuser() : 28'($urandom());
  endfunction

  task run();
    vif.valid <= 1'b0;
    vif.last <= 1'b0;
    vif.keep <= '0;
    vif.data <= '0;
    vif.user <= '0;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        // Drop a segment cut by reset and offer an unstarted one again
        if (current != null && beat > 0) current = null;
        beat = 0;
        if (current == null && queue.size() > 0) current = queue.pop_front();
        if (current != null) drive_beat();
        else vif.valid <= 1'b0;
        continue;
      end
      if (vif.ready && !ready_seen) begin
        ready_seen = 1'b1;
        first_ready_cycle = now;
      end
      if (vif.valid && !vif.ready) stall_cycles++;
      if (vif.valid && vif.ready) begin
        beats_sent++;
        last_accept = now;
        if (vif.last) begin
          segments_sent++;
          if (current.malformed) malformed_sent++;
          bytes_sent += current.length();
          sb.segment_accepted(current);
          current = null;
          beat = 0;
        end else begin
          beat++;
        end
        if (gap_pct > 0 && $urandom_range(99) < gap_pct) gap = $urandom_range(gap_max, 1);
      end
      if (vif.valid && !vif.ready) continue;
      if (current == null && queue.size() > 0) current = queue.pop_front();
      if (current != null && gap == 0) drive_beat();
      else vif.valid <= 1'b0;
      if (gap > 0) gap--;
    end
  endtask

endclass
