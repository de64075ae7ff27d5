// Per-flow scoreboard

class txd_exp_packet;
  int unsigned seq;
  byte bytes[$];
  out_tuser_t user;
  bit err_any;
  longint unsigned accept_cycle;
  string what;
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

  longint unsigned segments_in;
  longint unsigned events_expected;
  longint unsigned events_matched;
  longint unsigned packets_expected;
  longint unsigned packets_matched;
  longint unsigned zero_length_in;
  longint unsigned busy_arrivals;
  int unsigned pending_events;
  int unsigned pending_packets;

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
    ref_model.segment(flow_id_t'(flow), svc_t'(seg.svc), seg.flow_start, seg.flow_end, seg.payload,
                      seg.malformed, 1'b0, events, verdict);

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

    expected = packet.user;
    if (packet.err_any) expected.err = user.err;
    if (wb_err_flows.exists(flow)) apply_write_error(flow, packet, expected, user);
    if (user !== expected) begin
      tb_error($sformatf("flow %0d segment %0d (%s): TUSER %s, expected %s", flow, packet.seq,
                         packet.what, user_text(user), user_text(expected)));
    end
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
    if (packet.bytes.size() == 0 && beats != 1) begin
      tb_error($sformatf("flow %0d: zero-length segment released as %0d beats", flow, beats));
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
