// Segment item

class txd_seg;

  int unsigned flow_id;
  int unsigned svc;
  bit flow_start;
  bit flow_end;
  byte payload[$];
  bit malformed;
  bit from_case;

  // TKEEP of each beat when given, with the kept bytes of all beats in payload
  logic [63:0] keep_masks[$];

  // Expected outcome flags set by a test
  bit ctx_restart;
  bit err_any;

  // Descriptor fields of the lookaside variant
  longint unsigned cookie;
  int payload_offset = -1;
  bit len_error;
  longint unsigned desc_length;
  bit dma_error;
  longint unsigned payload_addr;

  // Filled in by the scoreboard
  int unsigned seq;
  longint unsigned accept_cycle;

  function new(int unsigned flow_id = 0, int unsigned svc = 0, bit flow_start = 1'b0,
               bit flow_end = 1'b0);
    this.flow_id = flow_id;
    this.svc = svc;
    this.flow_start = flow_start;
    this.flow_end = flow_end;
  endfunction

  function int unsigned length();
    return payload.size();
  endfunction

  function logic [27:0] tuser();
    return {flow_end, flow_start, 6'(svc), 20'(flow_id)};
  endfunction

  function string describe();
    return $sformatf("flow %0d svc %0d start %0d end %0d len %0d%s%s", flow_id, svc, flow_start,
                     flow_end, len_error ? desc_length : payload.size(), len_error ? " length error" : "",
                     dma_error ? " payload read error" : "");
  endfunction

  // Length field of the descriptor
  function longint unsigned descriptor_length();
    return len_error ? desc_length : longint'(payload.size());
  endfunction

  function void fill_random(int unsigned length);
    payload.delete();
    for (int i = 0; i < length; i++) payload.push_back(byte'($urandom_range(255)));
  endfunction

  function void append_text(string text);
    for (int i = 0; i < text.len(); i++) payload.push_back(byte'(text[i]));
  endfunction

endclass
