// Per-flow scoreboard

class txd_exp_packet;
  int unsigned seq;
  byte bytes[$];
  out_tuser_t user;
  bit err_any;
  longint unsigned accept_cycle;
  string what;
  longint unsigned cookie;
  bit len_err;
  bit dma_err;
endclass

class txd_scoreboard;

  typedef struct {
    int unsigned seq;
    event_t      ev;
  } exp_event_t;

  txd_ref_model ref_model;
  exp_event_t exp_events[int unsigned][$];
  txd_exp_packet exp_packets[int unsigned][$];
  int unsigned next_seq[int unsigned];
  txd_axi_dram dram;
  longint unsigned ctx_base;
  bit wb_err_flows[int unsigned];
  longint unsigned write_error_verdicts;
  longint unsigned err_any_seen;

  longint unsigned segments_in;
  longint unsigned events_expected;
  longint unsigned events_matched;
  longint unsigned packets_expected;
  longint unsigned packets_matched;
  longint unsigned zero_length_in;
  longint unsigned busy_arrivals;
  int unsigned pending_events;
  int unsigned pending_packets;

  // Lookaside variant: segments complete as records in the completion ring
  bit lookaside;
  longint unsigned unscanned_in;

  function new(txd_ref_model ref_model);
    this.ref_model = ref_model;
  endfunction

  // Forget everything in flight, for a reset
  function void flush(txd_ref_model ref_model);
    this.ref_model = ref_model;
    exp_events.delete();
    exp_packets.delete();
    next_seq.delete();
    pending_events = 0;
    pending_packets = 0;
  endfunction

  function int unsigned pending();
    return pending_events + pending_packets;
  endfunction

  function string event_text(event_t ev);
    return $sformatf("flow %0d group %0d rule %0d seg_offset %0d flow_offset %0d epoch %0d rescan %0d slot %0d%s",
                     ev.flow_id, ev.group, ev.rule, ev.seg_offset, ev.flow_offset, ev.epoch,
                     ev.rescan, ev.slot, ev.reserved != 0 ? " reserved bits set" : "");
  endfunction

  function string user_text(out_tuser_t user);
    return $sformatf("flow %0d count %0d err %0d rescan %0d trunc %0d malformed %0d epoch %0d slot %0d%s",
                     user.flow_id, user.match_count, user.err, user.rescan, user.truncated,
                     user.malformed, user.epoch, user.slot, user.reserved != 0 ? " reserved bits set" : "");
  endfunction

  // Predict a segment accepted by the block
  function void segment_accepted(txd_seg seg);
    ref_event_t events[$];
    ref_verdict_t verdict;
    txd_exp_packet packet;
    exp_event_t item;
    int unsigned flow = seg.flow_id;

    if (exp_packets.exists(flow) && exp_packets[flow].size() > 0) busy_arrivals++;
    seg.seq = next_seq.exists(flow) ? next_seq[flow] : 0;
    next_seq[flow] = seg.seq + 1;
    seg.accept_cycle = tb_cycle;
    segments_in++;
    if (seg.length() == 0) zero_length_in++;
    if (seg.ctx_restart) ref_model.ctx_read_error(flow_id_t'(flow));
    if (lookaside && (seg.len_error || seg.dma_error)) begin
      lookaside_unscanned(seg, events, verdict);
    end else begin
      ref_model.segment(flow_id_t'(flow), svc_t'(seg.svc), seg.flow_start, seg.flow_end, seg.payload,
                        seg.malformed, 1'b0, events, verdict);
    end

    foreach (events[i]) begin
      item.seq = seg.seq;
      item.ev = '0;
      item.ev.rule = events[i].rule;
      item.ev.group = events[i].group;
      item.ev.seg_offset = events[i].seg_offset;
      item.ev.flow_id = flow_id_t'(flow);
      item.ev.flow_offset = events[i].flow_offset;
      item.ev.epoch = events[i].epoch;
      item.ev.rescan = events[i].rescan;
      item.ev.slot = events[i].slot;
      exp_events[flow].push_back(item);
      events_expected++;
      pending_events++;
    end

    packet = new();
    packet.seq = seg.seq;
    packet.what = seg.describe();
    for (int i = 0; i < seg.length() && i < MAX_SEG_BYTES; i++) packet.bytes.push_back(seg.payload[i]);
    packet.user = '0;
    packet.user.flow_id = flow_id_t'(flow);
    packet.user.match_count = verdict.match_count;
    packet.user.err = verdict.err;
    packet.user.rescan = verdict.rescan;
    packet.user.truncated = verdict.truncated;
    packet.user.malformed = verdict.malformed;
    packet.user.epoch = verdict.epoch;
    packet.user.slot = verdict.slot;
    packet.err_any = seg.err_any;
    packet.accept_cycle = tb_cycle;
    packet.cookie = seg.cookie;
    packet.len_err = lookaside && seg.len_error;
    packet.dma_err = lookaside && seg.dma_error && !seg.len_error;
    exp_packets[flow].push_back(packet);
    packets_expected++;
    pending_packets++;
  endfunction

  // Check one event against the flow's next expected event
  function void event_seen(event_t ev);
    int unsigned flow = ev.flow_id;
    int found = -1;
    if (!exp_events.exists(flow) || exp_events[flow].size() == 0) begin
      tb_error({"unexpected event: ", event_text(ev)});
      return;
    end
    if (exp_events[flow][0].ev === ev) begin
      void'(exp_events[flow].pop_front());
      pending_events--;
      events_matched++;
      return;
    end
    for (int i = 0; i < exp_events[flow].size(); i++) begin
      if (exp_events[flow][i].ev === ev) begin
        found = i;
        break;
      end
    end
    if (found >= 0) begin
      tb_error({"event out of order: ", event_text(ev), " while expecting ",
                event_text(exp_events[flow][0].ev)});
      exp_events[flow].delete(found);
    end else begin
      tb_error({"wrong event: ", event_text(ev), " expected ", event_text(exp_events[flow][0].ev)});
      void'(exp_events[flow].pop_front());
    end
    pending_events--;
  endfunction

  // Every event of a segment leaves no later than the first beat of its packet
  function void packet_started(logic [63:0] raw_user);
    out_tuser_t user = out_tuser_t'(raw_user);
    int unsigned flow = user.flow_id;
    if (!exp_packets.exists(flow) || exp_packets[flow].size() == 0) return;
    if (exp_events.exists(flow) && exp_events[flow].size() > 0 &&
        exp_events[flow][0].seq <= exp_packets[flow][0].seq) begin
      tb_error($sformatf("flow %0d segment %0d started release before its event %s", flow,
                         exp_packets[flow][0].seq, event_text(exp_events[flow][0].ev)));
    end
  endfunction

  // A context write error sets err on the flow's segments that start after it
  function void apply_write_error(int unsigned flow, txd_exp_packet packet, ref out_tuser_t expected,
                                  input out_tuser_t user);
    longint unit = longint'((ctx_base + 32 * longint'(flow)) >> 5);
    if (dram.write_err_answered.exists(unit) && packet.accept_cycle > dram.write_err_answered[unit]) begin
      expected.err = 1'b1;
      write_error_verdicts++;
    end else if (dram.write_err_issued.exists(unit)) begin
      expected.err = user.err;
    end
  endfunction

  function void check_verdict(txd_exp_packet packet, out_tuser_t user, string what);
    out_tuser_t expected;
    int unsigned flow = user.flow_id;
    expected = packet.user;
    if (packet.err_any) begin
      expected.err = user.err;
      if (user.err) err_any_seen++;
    end
    if (wb_err_flows.exists(flow)) apply_write_error(flow, packet, expected, user);
    if (user !== expected) begin
      tb_error($sformatf("flow %0d segment %0d (%s): %s %s, expected %s", flow, packet.seq,
                         packet.what, what, user_text(user), user_text(expected)));
    end
  endfunction

  // Check a released packet against the flow's oldest segment
  function void packet_released(logic [63:0] raw_user, byte bytes[$], int unsigned beats,
                                longint unsigned cycle);
    out_tuser_t user = out_tuser_t'(raw_user);
    out_tuser_t expected;
    int unsigned flow = user.flow_id;
    txd_exp_packet packet;
    if (!exp_packets.exists(flow) || exp_packets[flow].size() == 0) begin
      tb_error({"unexpected packet: ", user_text(user)});
      return;
    end
    packet = exp_packets[flow].pop_front();
    pending_packets--;
    check_verdict(packet, user, "TUSER");
    if (bytes.size() != packet.bytes.size()) begin
      tb_error($sformatf("flow %0d segment %0d (%s): %0d bytes released, expected %0d", flow,
                         packet.seq, packet.what, bytes.size(), packet.bytes.size()));
    end else begin
      foreach (bytes[i]) begin
        if (bytes[i] !== packet.bytes[i]) begin
          tb_error($sformatf("flow %0d segment %0d (%s): byte %0d is 0x%02h, expected 0x%02h", flow,
                             packet.seq, packet.what, i, bytes[i], packet.bytes[i]));
          break;
        end
      end
    end
    if (packet.bytes.size() > 0 && beats != (bytes.size() + 63) / 64) begin
      tb_error($sformatf("flow %0d segment %0d (%s): %0d bytes released in %0d beats", flow, packet.seq,
                         packet.what, bytes.size(), beats));
    end
    if (packet.bytes.size() == 0 && beats != 1) begin
      tb_error($sformatf("flow %0d: zero-length segment released as %0d beats", flow, beats));
    end
    packets_matched++;
  endfunction

  // A descriptor with a length or payload error completes unscanned
  function void lookaside_unscanned(txd_seg seg, output ref_event_t events[$], output ref_verdict_t verdict);
    byte none[$];
    unscanned_in++;
    if (seg.len_error) begin
      // Scan nothing and keep the byte offset, as a zero-length segment outside CNT[17]
      ref_model.segment(flow_id_t'(seg.flow_id), svc_t'(seg.svc), seg.flow_start, seg.flow_end, none,
                        1'b0, 1'b0, events, verdict);
      ref_model.counters[CNT_ZERO_LEN]--;
    end else begin
      // Advance the byte offset unscanned, as a malformed inline packet outside CNT[15]
      ref_model.segment(flow_id_t'(seg.flow_id), svc_t'(seg.svc), seg.flow_start, seg.flow_end, seg.payload,
                        1'b1, 1'b0, events, verdict);
      ref_model.counters[CNT_MALFORMED]--;
    end
    verdict.malformed = 1'b0;
    verdict.truncated = 1'b0;
  endfunction

  // Cookie of the flow's pending segment with this sequence number
  function bit cookie_of(int unsigned flow, int unsigned seq, output longint unsigned cookie);
    cookie = 0;
    if (!exp_packets.exists(flow)) return 1'b0;
    for (int i = 0; i < exp_packets[flow].size(); i++) begin
      if (exp_packets[flow][i].seq == seq) begin
        cookie = exp_packets[flow][i].cookie;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check an event record of the completion ring
  function void event_record_seen(event_t ev, longint unsigned cookie);
    int unsigned flow = ev.flow_id;
    longint unsigned expected;
    if (exp_events.exists(flow) && exp_events[flow].size() > 0 &&
        cookie_of(flow, exp_events[flow][0].seq, expected) && cookie !== expected) begin
      tb_error($sformatf("event record cookie 0x%0h, expected 0x%0h: %s", cookie, expected, event_text(ev)));
    end
    event_seen(ev);
  endfunction

  // Check a segment record of the completion ring against the flow's oldest segment
  function void segment_record_seen(logic [255:0] record);
    out_tuser_t user;
    txd_exp_packet packet;
    int unsigned flow;
    bit len_err = record[166];
    bit dma_err = record[167];
    user = '0;
    user.flow_id = record[147:128];
    user.match_count = record[163:148];
    user.err = record[164];
    user.rescan = record[165];
    user.epoch = record[183:168];
    user.slot = record[184];
    flow = user.flow_id;
    if (record[255:185] != 0) tb_error($sformatf("segment record of flow %0d has reserved bits set", flow));
    if (!exp_packets.exists(flow) || exp_packets[flow].size() == 0) begin
      tb_error({"unexpected segment record: ", user_text(user)});
      return;
    end
    packet_started(64'(user));
    packet = exp_packets[flow].pop_front();
    pending_packets--;
    check_verdict(packet, user, "segment record");
    if (record[127:64] !== packet.cookie) begin
      tb_error($sformatf("flow %0d segment %0d (%s): cookie 0x%0h, expected 0x%0h", flow, packet.seq,
                         packet.what, record[127:64], packet.cookie));
    end
    if (len_err !== packet.len_err || dma_err !== packet.dma_err) begin
      tb_error($sformatf("flow %0d segment %0d (%s): len_err %0d dma_err %0d, expected %0d %0d", flow,
                         packet.seq, packet.what, len_err, dma_err, packet.len_err, packet.dma_err));
    end
    packets_matched++;
  endfunction

  // Report whatever never came out
  function void final_check();
    int reported = 0;
    foreach (exp_packets[flow]) begin
      for (int i = 0; i < exp_packets[flow].size(); i++) begin
        if (reported++ < 10) begin
          tb_error($sformatf("missing packet: flow %0d segment %0d (%s)", flow,
                             exp_packets[flow][i].seq, exp_packets[flow][i].what));
        end
      end
    end
    foreach (exp_events[flow]) begin
      for (int i = 0; i < exp_events[flow].size(); i++) begin
        if (reported++ < 20) begin
          tb_error({"missing event: ", event_text(exp_events[flow][i].ev)});
        end
      end
    end
    if (reported > 20) tb_error($sformatf("%0d packets and events missing in all", reported));
  endfunction

endclass
