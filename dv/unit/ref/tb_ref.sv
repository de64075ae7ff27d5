// Reference model check against re
//
// +CASE_DIR=build/cases/NAME (a folder written by dv/tests/dfa_build.py). Optional: +EXPECT_ERR=1
// (the case has table faults), +EXPECT_ERR_RULE=1, +EXPECT_ZERO_LEN=N, +EXPECT_MALFORMED=N,
// +EXPECT_INVALID_CTX=N, +EXPECT_OVERSIZE=N, +EXPECT_TABLE_ERR=N.

module tb_ref;

  import txd_pkg::*;
  import txd_regs_pkg::*;
  import txd_ref_pkg::*;

  localparam int WATCHDOG_SEGMENTS = 1_000_000;

  string case_dir;
  txd_mem mem;
  txd_ref_model model;
  int found[string];
  int expected[string];
  bit err_flow[int];
  int segments;
  int err_verdicts;
  int err_rule_events;
  bit failed;

  function automatic void fail(string reason);
    if (!failed) $display("TEST FAILED: %s", reason);
    failed = 1;
  endfunction

  function automatic int nibble(byte char);
    int code;
    code = int'(char);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  function automatic bit decode_hex(string text, ref byte payload[$]);
    payload.delete();
    if (text == "-") return 1;
    if (text.len() % 2 != 0) return 0;
    for (int i = 0; i < text.len(); i += 2) begin
      int high;
      int low;
      high = nibble(text[i]);
      low  = nibble(text[i+1]);
      if (high < 0 || low < 0) return 0;
      payload.push_back(byte'(high * 16 + low));
    end
    return 1;
  endfunction

  // Check for the trailing M of a malformed segment
  function automatic bit has_flag(string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return last >= 1 && text[last] == "M" && text[last-1] == " ";
  endfunction

  function automatic string match_key(int flow, int group, int rule, longint offset);
    return $sformatf("%0d %0d %0d %0d", flow, group, rule, offset);
  endfunction

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  // Program a slot and commit it
  task automatic program_slot(string name, bit slot);
    int fd;
    string text;
    int unsigned addr;
    int unsigned value;
    int count;
    fd = open_file(name);
    if (fd == 0) return;
    count = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%h %h", addr, value) != 2) continue;
      if (!model.reg_write(reg_addr_t'(addr), value))
        fail($sformatf("register write 0x%04h refused", addr));
      count++;
    end
    $fclose(fd);
    if (!model.commit(slot)) fail($sformatf("COMMIT of slot %0d failed", slot));
    $display("tb_ref: %0d register writes, slot %0d committed, epoch %0d", count, slot,
             model.epoch);
  endtask

  // Read the segment index of the slot 1 COMMIT, -1 without one
  function automatic int commit_point();
    int fd;
    string text;
    int unsigned index;
    int unsigned slot;
    fd = open_file("commit.txt");
    if (fd == 0) return -1;
    index = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%h %h", index, slot) == 2) begin
        $fclose(fd);
        return int'(index);
      end
    end
    $fclose(fd);
    return -1;
  endfunction

  // Check one segment's events and verdict
  function automatic void check_segment(int flow, int len, bit malformed, ref ref_event_t events[$],
                                        input ref_verdict_t verdict, input int slot, int epoch,
                                        int rescan);
    int scanned;
    scanned = (len > MAX_SEG_BYTES) ? MAX_SEG_BYTES : len;
    if (verdict.match_count != ((events.size() > 65535) ? 65535 : events.size()))
      fail($sformatf(
           "flow %0d: match_count %0d for %0d events", flow, verdict.match_count, events.size()));
    if (verdict.malformed != malformed)
      fail($sformatf("flow %0d: malformed flag %0d", flow, verdict.malformed));
    if (verdict.truncated != (len > MAX_SEG_BYTES))
      fail($sformatf("flow %0d: truncated flag wrong", flow));
    if (verdict.slot != slot || verdict.epoch != epoch || verdict.rescan != rescan)
      fail($sformatf(
           "flow %0d segment %0d: slot %0d epoch %0d rescan %0d, expected %0d %0d %0d",
           flow,
           segments,
           verdict.slot,
           verdict.epoch,
           verdict.rescan,
           slot,
           epoch,
           rescan
           ));
    if ((malformed || len == 0) && events.size() != 0)
      fail($sformatf("flow %0d: events from an unscanned segment", flow));
    if (verdict.err) begin
      err_flow[flow] = 1;
      err_verdicts++;
    end
    foreach (events[i]) begin
      if (events[i].flow_id != flow_id_t'(flow))
        fail($sformatf("flow %0d: event flow_id %0d", flow, events[i].flow_id));
      if (events[i].slot != verdict.slot || events[i].epoch != verdict.epoch || events[i].rescan != verdict.rescan)
        fail($sformatf("flow %0d: event version fields differ from the verdict", flow));
      if (events[i].seg_offset == 0 || events[i].seg_offset > scanned)
        fail($sformatf(
             "flow %0d: seg_offset %0d outside 1..%0d", flow, events[i].seg_offset, scanned));
      if (i > 0 && events[i].seg_offset < events[i-1].seg_offset)
        fail($sformatf("flow %0d: events out of order at seg_offset %0d", flow, events[i].seg_offset
             ));
      if (events[i].rule == ERR_RULE) begin
        err_rule_events++;
        continue;
      end
      found[match_key(flow, events[i].group, events[i].rule, events[i].flow_offset)]++;
    end
  endfunction

  // Run the traffic through the model
  task automatic run_traffic();
    int fd;
    int seg_fd;
    int commit_at;
    int slot;
    int epoch;
    int rescan;
    string seg_text;
    string text;
    string hex;
    bit malformed;
    int unsigned flow;
    int unsigned svc;
    int unsigned start;
    int unsigned finish;
    int unsigned len;
    int fields;
    byte payload[$];
    ref_event_t events[$];
    ref_verdict_t verdict;
    int total_events;
    commit_at = commit_point();
    fd = open_file("traffic.txt");
    seg_fd = open_file("expect_seg.txt");
    if (fd == 0 || seg_fd == 0) return;
    total_events = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if (segments == commit_at) program_slot("regs_slot1.txt", 1);
      if (!$fgets(
              seg_text, seg_fd
          ) || $sscanf(
              seg_text, "%d %d %d", slot, epoch, rescan
          ) != 3) begin
        fail("expect_seg.txt is shorter than traffic.txt");
        break;
      end
      fields = $sscanf(text, "%h %h %h %h %h %s", flow, svc, start, finish, len, hex);
      if (fields != 6) continue;
      malformed = has_flag(text);
      if (!decode_hex(hex, payload) || payload.size() != len) begin
        fail($sformatf("bad traffic line %0d", segments + 1));
        break;
      end
      model.segment(flow_id_t'(flow), svc_t'(svc), start[0], finish[0], payload, malformed,
                    len > MAX_SEG_BYTES, events, verdict);
      check_segment(flow, len, malformed, events, verdict, slot, epoch, rescan);
      total_events += events.size();
      segments++;
      if (segments % 100 == 0) $display("tb_ref: %0d segments, %0d events", segments, total_events);
      #1;
    end
    $fclose(fd);
    $fclose(seg_fd);
    $display("tb_ref: traffic done, %0d segments, %0d events, %0d err verdicts", segments,
             total_events, err_verdicts);
  endtask

  // Compare against the re matches both ways
  task automatic compare();
    int fd;
    string text;
    int flow;
    int group;
    int rule;
    longint offset;
    int compared;
    int missing;
    int extra;
    int total;
    fd = open_file("expect_re.txt");
    if (fd == 0) return;
    total = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%d %d %d %d", flow, group, rule, offset) != 4) continue;
      expected[match_key(flow, group, rule, offset)]++;
      total++;
    end
    $fclose(fd);

    compared = 0;
    missing = 0;
    extra = 0;
    foreach (expected[key]) begin
      void'($sscanf(key, "%d", flow));
      if (err_flow.exists(flow)) continue;
      compared += expected[key];
      if (!found.exists(key) || found[key] < expected[key]) begin
        missing++;
        if (missing <= 10) $display("tb_ref: missing match %s", key);
      end
    end
    foreach (found[key]) begin
      if (!expected.exists(key) || expected[key] < found[key]) begin
        extra++;
        if (extra <= 10) $display("tb_ref: extra match %s", key);
      end
    end
    $display(
        "tb_ref: %0d expected matches, %0d compared exactly, %0d flows with errors, %0d missing, %0d extra",
        total, compared, err_flow.num(), missing, extra);
    if (missing != 0 || extra != 0)
      fail($sformatf("%0d missing and %0d extra matches", missing, extra));
    if (compared == 0) fail("no match was compared");
  endtask

  // Compare the saved states of open flows with the table walk of the builder
  task automatic compare_states();
    int fd;
    string text;
    int flow;
    int gidx;
    int state;
    int compared;
    state_q_t states;
    fd = open_file("expect_states.txt");
    if (fd == 0) return;
    compared = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%d %d %d", flow, gidx, state) != 3 || err_flow.exists(flow)) continue;
      states = model.flow_states(flow_id_t'(flow));
      if (gidx >= states.size() || states[gidx] != state_t'(state))
        fail($sformatf("flow %0d group index %0d: saved state differs from %0d", flow, gidx, state
             ));
      compared++;
    end
    $fclose(fd);
    $display("tb_ref: %0d saved states compared", compared);
  endtask

  // Check the counters the case names
  function automatic void check_counter(string name, int index);
    int value;
    if ($value$plusargs({name, "=%d"}, value) && model.counters[index] != value)
      fail($sformatf("%s: counter %0d, expected %0d", name, model.counters[index], value));
  endfunction

  initial begin : watchdog
    #(WATCHDOG_SEGMENTS);
    $display("TEST FAILED: watchdog after %0d segments", WATCHDOG_SEGMENTS);
    $error("tb_ref watchdog");
    $finish;
  end

  initial begin : main
    int lines;
    int expect_err;
    int expect_err_rule;
    failed = 0;
    segments = 0;
    err_verdicts = 0;
    err_rule_events = 0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) begin
      fail("no +CASE_DIR");
    end else begin
      $display("tb_ref: case %s", case_dir);
      mem   = new();
      lines = mem.load_file({case_dir, "/mem.txt"});
      if (lines <= 0) fail("no DRAM image");
      lines = mem.load_errors({case_dir, "/errors.txt"});
      if (lines < 0) fail("no error list");
      $display("tb_ref: %0d DRAM lines, %0d error ranges", mem.lines.num(), lines);
      model = new(mem);
      if (!failed) program_slot("regs.txt", 0);
      if (model.reg_write(REG_ERR_FLOW, 32'h8000_0000)) fail("write to the read-only ERR_FLOW accepted");
      if (model.reg_write(REG_CONFIG, 32'h0)) fail("write to the read-only CONFIG accepted");
      if (!failed) run_traffic();
      if (!failed) compare();
      if (!failed) compare_states();

      // Check the error and special-segment expectations
      expect_err = 0;
      expect_err_rule = 0;
      void'($value$plusargs("EXPECT_ERR=%d", expect_err));
      void'($value$plusargs("EXPECT_ERR_RULE=%d", expect_err_rule));
      if (expect_err != 0 && err_verdicts == 0) fail("no segment had err, the fault was never hit");
      if (expect_err == 0 && err_verdicts != 0)
        fail($sformatf("%0d segments had err", err_verdicts));
      if (expect_err_rule != 0 && err_rule_events == 0) fail("no event with rule 0xFFFF");
      if (expect_err_rule == 0 && err_rule_events != 0)
        fail($sformatf("%0d events with rule 0xFFFF", err_rule_events));
      check_counter("EXPECT_ZERO_LEN", CNT_ZERO_LEN);
      check_counter("EXPECT_MALFORMED", CNT_MALFORMED);
      check_counter("EXPECT_INVALID_CTX", CNT_INVALID_CTX);
      check_counter("EXPECT_OVERSIZE", CNT_OVERSIZE);
      check_counter("EXPECT_BYTES", CNT_BYTES_IN);
      check_counter("EXPECT_TABLE_ERR", CNT_TABLE_ERR);
    end
    if (failed) $error("tb_ref failed");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
