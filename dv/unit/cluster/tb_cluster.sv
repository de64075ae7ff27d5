// Cluster testbench

module tb_cluster;
  import txd_pkg::*;
  import txd_cluster_pkg::*;
  import txd_regs_pkg::*;

  localparam int PB_LATENCY = 3;
  localparam int READY_WAIT_BOUND = 4096;
  localparam int USED_GROUPS = 4;
  localparam addr_t CLASS_MAP_BASE = addr_t'(40'hF0_0000_0000);
  localparam int IMAGE_GROUPS = NUM_GROUPS;

  // Expected record of a thread
  typedef struct {
    bit          accept;
    bit          last;
    bit          err;
    bit          fill_err;
    bit          list;
    int unsigned seg_offset;
    int unsigned state;
  } exp_rec_t;

  class thread_c;
    int             id;
    int             lane;
    int             entry;
    thread_create_t rec;
    int             pages        [$];
    int unsigned    state_at     [$];
    int unsigned    class_at     [$];
    int unsigned    next_at      [$];
    exp_rec_t       exp          [$];
    int             committed;
    int             last_issue;
    int             fetches;
    int             fetch_offset;
    int             final_offset;
    bit             marker_seen;
    bit             reserve_out;
    bit             counted_free;
  endclass

  typedef struct {
    l2_req_t req;
    longint  due;
  } l2_item_t;

  // Settings
  int     cycle_limit;
  int     max_live;
  int     thread_total;
  int     max_len;
  int     threshold;
  int     oldest;
  int     l2_min;
  int     l2_max;
  int     err_permille;
  int     terr_pct;
  int     accept_pct;
  int     accept_ready_pct;
  int     win_ready_pct;
  int     l2_ready_pct;
  int     release_delay;
  bit     release_after_parked;
  int     state_bits_max;
  int     state_bits_min;
  int     row_shift_min;
  int     row_shift_max;
  int     reset_at;
  bit     busy_mode;
  longint busy_from;
  longint busy_to;
  int     busy_bound;
  int     class_err_pct;
  int     start_pct;
  string  hot_keys;
  string  case_dir;
  string  scenario;
  int     batch_repeat;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Cluster ports
  logic                          create_valid;
  logic                          create_ready;
  thread_create_t                create_rec;
  logic                          credit_return  [ NUM_LANES];
  logic                          accept_valid;
  logic                          accept_ready;
  accept_t                       accept_rec;
  logic                          release_valid;
  pool_release_t                 release_rec;
  logic                          win_req_valid  [ WIN_PORTS];
  logic                          win_req_ready  [ WIN_PORTS];
  win_req_t                      win_req        [ WIN_PORTS];
  logic                          win_resp_valid [ WIN_PORTS];
  win_resp_t                     win_resp       [ WIN_PORTS];
  logic                          l2_req_valid;
  l2_req_t                       l2_req;
  logic                          l2_req_open;
  logic           [L2_BANKS-1:0] l2_req_credit;
  logic                          l2_resp_valid;
  logic                          l2_resp_ready;
  l2_resp_t                      l2_resp;
  logic                          class_wr_valid;
  class_wr_t                     class_wr;
  logic                          hot_wr_valid;
  hot_wr_t                       hot_wr;
  group_desc_t                   group_desc     [NUM_VSLOTS] [NUM_GROUPS];
  logic           [         5:0] warp_threshold;
  logic           [        15:0] oldest_bound;
  cluster_stats_t                stats;
  par_inject_t                   par_inject;
  logic                          par_injected;
  par_report_t                   par_l1_report;
  par_report_t                   par_hot_report;
  par_report_t                   par_class_report;
  logic                          reload_valid;
  par_reload_t                   reload_rec;
  logic                          reload_ready;

  txd_cluster #(
      .CLUSTER_ID(0)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_create_valid  (create_valid),
      .o_create_ready  (create_ready),
      .i_create        (create_rec),
      .o_credit_return (credit_return),
      .o_accept_valid  (accept_valid),
      .i_accept_ready  (accept_ready),
      .o_accept        (accept_rec),
      .i_release_valid (release_valid),
      .i_release       (release_rec),
      .o_win_req_valid (win_req_valid),
      .i_win_req_ready (win_req_ready),
      .o_win_req       (win_req),
      .i_win_resp_valid(win_resp_valid),
      .i_win_resp      (win_resp),
      .o_l2_req_valid  (l2_req_valid),
      .o_l2_req        (l2_req),
      .i_l2_req_open   (l2_req_open),
      .i_l2_req_credit (l2_req_credit),
      .i_l2_resp_valid (l2_resp_valid),
      .o_l2_resp_ready (l2_resp_ready),
      .i_l2_resp       (l2_resp),
      .i_class_wr_valid(class_wr_valid),
      .i_class_wr      (class_wr),
      .i_hot_wr_valid  (hot_wr_valid),
      .i_hot_wr        (hot_wr),
      .i_group_desc    (group_desc),
      .i_l1_clear      (1'b0),
      .i_l1_clear_slot (1'b0),
      .i_warp_threshold(warp_threshold),
      .i_oldest_bound  (oldest_bound),
      .o_stats         (stats),
      .i_par_inject    (par_inject),
      .o_par_injected  (par_injected),
      .o_par_l1_report (par_l1_report),
      .o_par_hot_report(par_hot_report),
      .o_par_class_report(par_class_report),
      .o_reload_valid  (reload_valid),
      .o_reload        (reload_rec),
      .i_reload_ready  (reload_ready)
  );

  // Commit sequencer: loads the class maps and hot rows from its own line port
  logic     commit_start;
  logic     commit_slot;
  logic     commit_busy;
  logic     commit_done;
  logic     commit_fail;
  logic     ctx_clear_start;
  logic     ctx_clear_done;
  logic     ctx_clear_busy;
  logic     cs_req_valid;
  logic     cs_req_ready;
  l2_req_t  cs_req;
  logic     cs_resp_valid;
  logic     cs_resp_ready;
  l2_resp_t cs_resp;

  logic      cs_class_wr_valid;
  class_wr_t cs_class_wr;
  logic      cs_hot_wr_valid;
  hot_wr_t   cs_hot_wr;

  txd_commit_seq u_commit (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (commit_start),
      .i_slot           (commit_slot),
      .i_group_desc     (group_desc),
      .i_reload_valid   (1'b0),
      .i_reload         ('0),
      .o_reload_pop     (),
      .i_reload_slot_ok ('1),
      .o_reload_busy    (),
      .o_reload_slot    (),
      .o_busy           (commit_busy),
      .o_done           (commit_done),
      .o_fail           (commit_fail),
      .o_ctx_clear_start(ctx_clear_start),
      .i_ctx_clear_done (ctx_clear_done),
      .o_ctx_clear_busy (ctx_clear_busy),
      .o_l2_req_valid   (cs_req_valid),
      .i_l2_req_ready   (cs_req_ready),
      .o_l2_req         (cs_req),
      .i_l2_resp_valid  (cs_resp_valid),
      .o_l2_resp_ready  (cs_resp_ready),
      .i_l2_resp        (cs_resp),
      .o_class_wr_valid (cs_class_wr_valid),
      .o_class_wr       (cs_class_wr),
      .o_hot_wr_valid   (cs_hot_wr_valid),
      .o_hot_wr         (cs_hot_wr)
  );

  // Reload writes of the bench share the commit sequencer's write path
  logic      tb_class_wr_valid;
  class_wr_t tb_class_wr;
  logic      tb_hot_wr_valid;
  hot_wr_t   tb_hot_wr;

  assign class_wr_valid = cs_class_wr_valid || tb_class_wr_valid;
  assign class_wr = tb_class_wr_valid ? tb_class_wr : cs_class_wr;
  assign hot_wr_valid = cs_hot_wr_valid || tb_hot_wr_valid;
  assign hot_wr = tb_hot_wr_valid ? tb_hot_wr : cs_hot_wr;

  // L1 data parity test state
  bit              par_l1;
  bit              par_arm_wanted;
  bit              par_first_set_fresh;
  bit              made_first_fresh;
  bit              touched_sets   [int];
  int              par_index_group[int];
  bit              par_group_seen [int];
  bit              par_pending;
  int              par_arms;
  int              par_pulses;
  int              par_reports;
  int              par_bcast;
  int              par_repeat;
  int              par_groups;
  thread_c         par_group_first;
  logic [L1_BANKS-1:0] par_bank_err_r;

  // L1 parity model: MSHR lines, way lines and stored errors, from the MSHR ports
  bit              mshr_pending   [L1_MSHRS];
  longint          mshr_key       [L1_MSHRS];
  int              mshr_way       [L1_MSHRS];
  int              mshrs_pending;
  longint          way_line       [int];
  int              bad_word       [longint];
  int              bad_injection  [longint];
  bit              injection_read [int];
  longint          drop_cycle     [longint];
  par_report_t     exp_l1_report;
  longint          par_fail_reads;
  longint          par_converts;
  longint          par_joins;
  longint          par_lower_losses;
  longint          par_drop_losses;
  longint          par_busy_reads;
  longint          par_busy_held;

  // MSHR-busy parity rounds
  typedef enum int {
    ROUND_IDLE,
    ROUND_FIRST,
    ROUND_WAIT_BAD,
    ROUND_AGAIN,
    ROUND_SETTLE,
    ROUND_LOAD,
    ROUND_BUSY,
    ROUND_HOLD
  } round_phase_e;

  round_phase_e    round_phase;
  int              round_budget;
  int              round_hold;
  int              round_left;
  int              round_slot;
  int              round_group;
  int              round_state;
  byte unsigned    round_payload  [$];
  longint          round_key;
  int              round_word;
  int              round_set;
  bit              round_arm;
  longint          round_since;
  int              round_loads;
  int              round_load_lane;
  bit              round_lines    [longint];
  int              rounds_done;
  int              rounds_skipped;
  bit              l2_freeze;

  // Table model
  int unsigned         state_bits [NUM_VSLOTS] [NUM_GROUPS];
  int unsigned         row_shift  [NUM_VSLOTS] [NUM_GROUPS];
  int unsigned         start_state[NUM_VSLOTS] [NUM_GROUPS];
  int unsigned         hot_state  [NUM_VSLOTS] [NUM_GROUPS];
  bit                  hot_valid  [NUM_VSLOTS] [NUM_GROUPS];
  int unsigned         hot_key    [NUM_VSLOTS] [NUM_GROUPS] [HOT_ROWS];

  // Tables built from regexes, in slot 0 or in both slots alike
  bit                  case_mode;
  bit                  both_slots;
  logic        [511:0] image      [longint];
  addr_t               case_base  [NUM_GROUPS];
  addr_t               case_map   [NUM_GROUPS];

  function automatic logic [63:0] mix(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic addr_t table_base(input int slot, input int group);
    if (case_mode) return case_base[group];
    return addr_t'(slot * NUM_GROUPS + group + 1) << 24;
  endfunction

  function automatic addr_t class_map_addr(input int slot, input int group);
    if (case_mode) return case_map[group];
    return CLASS_MAP_BASE | (addr_t'(slot * NUM_GROUPS + group) << 8);
  endfunction

  // One line as the commit sequencer reads it
  function automatic line_t commit_line(input line_addr_t line);
    line_t data;
    addr_t addr;
    addr = addr_t'(line) << 6;
    if (case_mode) return image.exists(longint'(line)) ? image[longint'(line)] : '0;
    if (addr >= CLASS_MAP_BASE) begin
      int index;
      index = int'((addr - CLASS_MAP_BASE) >> 8);
      for (int b = 0; b < LINE_BYTES; b++) begin
        data[8*b+:8] = 8'(class_of(index / NUM_GROUPS, index % NUM_GROUPS, int'(addr[7:0]) + b));
      end
      return data;
    end
    for (int w = 0; w < LINE_WORDS; w++) data[WORD_W*w+:WORD_W] = word_at(addr | addr_t'(4 * w));
    return data;
  endfunction

  function automatic byte unsigned image_byte(input addr_t addr);
    logic [511:0] line;
    line = image.exists(longint'(addr >> 6)) ? image[longint'(addr>>6)] : '0;
    return line[8*addr[5:0]+:8];
  endfunction

  // Class of a byte; a few classes lie beyond the row when class errors are asked for
  function automatic int unsigned class_of(input int slot, input int group, input int b);
    logic [63:0] h;
    if (case_mode) return image_byte(case_map[group] + addr_t'(b)) & 8'h3F;
    h = mix({32'hC1A5, 8'(slot), 8'(group), 8'(b), 8'h0});
    if (row_shift[slot][group] < CLASS_W && int'(h[47:40]) % 100 < class_err_pct) begin
      return (int'(h[5:0]) | (1 << row_shift[slot][group])) & (NUM_CLASSES - 1);
    end
    return int'(h[5:0]) & ((1 << row_shift[slot][group]) - 1);
  endfunction

  function automatic bit is_hot_state(input int slot, input int group, input int unsigned state);
    return state == start_state[slot][group] || (hot_valid[slot][group] && state == hot_state[slot][group]);
  endfunction

  // Return the transition word stored at a table address
  function automatic word_t word_at(input addr_t addr);
    int    index;
    int    slot;
    int    group;
    logic [63:0] h;
    trans_t t;
    if (case_mode) begin
      logic [511:0] line;
      line = image.exists(longint'(addr >> 6)) ? image[longint'(addr>>6)] : '0;
      return line[32*addr[5:2]+:32];
    end
    index = int'(addr >> 24) - 1;
    slot = index / NUM_GROUPS;
    group = index % NUM_GROUPS;
    h = mix({24'h0, addr});
    t = '0;
    if (slot < NUM_VSLOTS && group < NUM_GROUPS) begin
      t.next_state = state_t'(h[23:0] & ((64'd1 << state_bits[slot][group]) - 1));
      if (terr_pct > 0 && int'(h[47:40]) % 100 < terr_pct) begin
        t.next_state = t.next_state | (state_t'(1) << state_bits[slot][group]);
      end
      t.accept = int'(h[39:32]) % 100 < accept_pct;
      t.list = h[48];
      t.reserved = h[54:49];
    end else begin
      t = trans_t'(h[31:0]);
    end
    return word_t'(t);
  endfunction

  function automatic bit line_error(input logic slot, input line_addr_t line);
    logic [63:0] h;
    h = mix({23'h0, slot, 6'h3F, line} ^ 64'hE77E77);
    return int'(h[15:0] % 1000) < err_permille;
  endfunction

  // Payload pages
  byte unsigned page_mem           [NUM_PAGES] [  PAGE_BYTES];
  page_t        page_link          [NUM_PAGES];
  int           free_pages         [        $];

  // Threads
  thread_c      by_flow            [int];
  thread_c      by_entry           [NUM_LANES] [LANE_THREADS];
  int           credits            [NUM_LANES];
  int           freeable           [NUM_LANES];
  int           created;
  int           finished;
  int           errors;
  int           next_lane;
  int           shared_out;

  // Counters
  longint       issue_lanes_sum;
  longint       useful_sum;
  longint       loser_sum;
  longint       miss_sum;
  longint       measure_from;
  longint       measure_to;
  longint       active_cycles;
  longint       fetch_sum;
  longint       mshr_full_cycles;
  int           fill_err_markers;
  int           terr_markers;
  longint       table_err_sum;
  longint       read_err_sum;
  longint       two_table_errs;
  longint       s5_table_errs;
  longint       wake_table_errs;
  longint       wakes_back;
  int           page_cross_threads;
  int           unused_windows;
  int           full_same_warps;
  int           full_parked_warps;
  int           oldest_picks;
  int           switch_outs;
  int           max_ready_wait;
  int           accepts_seen;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  // Check the windows a thread fetched against the bytes it stepped
  function automatic bit window_count_ok(input thread_c t);
    int used;
    used = (t.final_offset - 1) / WINDOW_BYTES + 1;
    if (t.fetches == used) return 1;
    return t.fetches == used + 1 && t.final_offset < int'(t.rec.len)
        && used * WINDOW_BYTES < int'(t.rec.len);
  endfunction

  // Build a thread and its expected records
  function automatic thread_c make_thread(input int lane, input int slot, input int group,
                                          input int start_state, input int len,
                                          input thread_c copy_of, input byte unsigned payload[$]);
    thread_c t;
    int npages;
    int unsigned state;
    t = new();
    t.id = created;
    t.lane = lane;
    npages = (len + PAGE_BYTES - 1) / PAGE_BYTES;
    for (int i = 0; i < npages; i++) begin
      int p;
      p = free_pages.pop_front();
      t.pages.push_back(p);
      for (int b = 0; b < PAGE_BYTES; b++) begin
        if (payload.size() > 0) begin
          page_mem[p][b] = (i * PAGE_BYTES + b < len) ? payload[i*PAGE_BYTES+b] : 8'h0;
        end else begin
          page_mem[p][b] = (copy_of != null) ? page_mem[copy_of.pages[i]][b] : 8'($urandom);
        end
      end
    end
    for (int i = 0; i < npages; i++) begin
      page_link[t.pages[i]] = (i + 1 < npages) ? page_t'(t.pages[i+1]) : page_t'($urandom);
    end

    t.rec = '0;
    t.rec.lane = lane_t'(lane);
    t.rec.svec.state = state_t'(start_state);
    t.rec.svec.offset = '0;
    t.rec.svec.group = group_t'(group);
    t.rec.svec.gidx = gidx_t'($urandom);
    t.rec.svec.slot = 1'(slot);
    t.rec.svec.rescan = 1'($urandom);
    t.rec.ctx_idx = ctx_idx_t'($urandom);
    t.rec.flow_id = flow_id_t'(created);
    t.rec.flow_base = $urandom;
    t.rec.seq = seq_t'($urandom);
    t.rec.seg_id = seg_id_t'($urandom);
    t.rec.len = offset_t'(len);
    t.rec.first_page = page_t'(t.pages[0]);
    t.rec.second_page = (npages > 1) ? page_t'(t.pages[1]) : page_t'($urandom);
    t.rec.group_mask = gmask_t'($urandom);
    t.rec.table_base = table_base(slot, group);
    t.rec.state_bits = STATE_BITS_W'(state_bits[slot][group]);
    t.rec.row_shift = ROW_SHIFT_W'(row_shift[slot][group]);
    t.rec.base_hash = line_hash(t.rec.table_base[ADDR_W-1:LINE_OFFSET_W]);

    // Walk the segment with the step rule
    state = start_state;
    for (int k = 0; k < len; k++) begin
      int unsigned b;
      int unsigned cls;
      addr_t addr;
      trans_t tr;
      exp_rec_t e;
      b   = page_mem[t.pages[k/PAGE_BYTES]][k%PAGE_BYTES];
      cls = class_of(slot, group, b);
      t.state_at.push_back(state);
      t.class_at.push_back(cls);
      addr = t.rec.table_base | (addr_t'(state) << (row_shift[slot][group] + 2)) | (addr_t'(cls) << 2);
      e = '{default: 0};
      e.seg_offset = k + 1;
      if ((cls >> row_shift[slot][group]) != 0) begin
        e.last = 1;
        e.err  = 1;
        t.exp.push_back(e);
        t.next_at.push_back(0);
        break;
      end
      // A hot-row step reads the row loaded at commit, never the line port
      if (!is_hot_state(
              slot, group, state
          ) && line_error(
              1'(slot), addr[ADDR_W-1:LINE_OFFSET_W]
          )) begin
        e.last = 1;
        e.err = 1;
        e.fill_err = 1;
        t.exp.push_back(e);
        t.next_at.push_back(0);
        break;
      end
      tr = trans_t'(word_at(addr));
      t.next_at.push_back(tr.next_state);
      if ((int'(tr.next_state) >> state_bits[slot][group]) != 0) begin
        e.last = 1;
        e.err  = 1;
        t.exp.push_back(e);
        break;
      end
      e.accept = tr.accept;
      e.list   = tr.list;
      e.state  = tr.next_state;
      e.last   = (k + 1 == len);
      if (e.accept || e.last) t.exp.push_back(e);
      state = tr.next_state;
    end
    t.final_offset = t.exp[$].seg_offset;
    t.last_issue   = -1;
    for (int k = 0; k < t.class_at.size(); k++) begin
      addr_t a;
      line_addr_t ln;
      a = t.rec.table_base | (addr_t'(t.state_at[k]) << (row_shift[slot][group] + 2))
          | (addr_t'(t.class_at[k]) << 2);
      ln = a[ADDR_W-1:LINE_OFFSET_W];
      if (k == 0) made_first_fresh = !touched_sets.exists(l1_set_key(ln));
      if (!is_hot_state(slot, group, t.state_at[k])) touched_sets[l1_set_key(ln)] = 1'b1;
    end
    return t;
  endfunction

  // Settings and tables
  initial begin
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 300000;
    if (!$value$plusargs("threads=%d", thread_total)) thread_total = 400;
    if (!$value$plusargs("max_live=%d", max_live)) max_live = 0;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 300;
    if (!$value$plusargs("threshold=%d", threshold)) threshold = 24;
    if (!$value$plusargs("oldest=%d", oldest)) oldest = 256;
    if (!$value$plusargs("l2_min=%d", l2_min)) l2_min = 8;
    if (!$value$plusargs("l2_max=%d", l2_max)) l2_max = 40;
    if (!$value$plusargs("err_permille=%d", err_permille)) err_permille = 0;
    if (!$value$plusargs("terr_pct=%d", terr_pct)) terr_pct = 0;
    if (!$value$plusargs("accept_pct=%d", accept_pct)) accept_pct = 3;
    if (!$value$plusargs("accept_ready=%d", accept_ready_pct)) accept_ready_pct = 70;
    if (!$value$plusargs("win_ready=%d", win_ready_pct)) win_ready_pct = 80;
    if (!$value$plusargs("l2_ready=%d", l2_ready_pct)) l2_ready_pct = 80;
    if (!$value$plusargs("release_delay=%d", release_delay)) release_delay = 20;
    release_after_parked = $test$plusargs("release_after_parked");
    if (!$value$plusargs("state_bits_max=%d", state_bits_max)) state_bits_max = 6;
    if (!$value$plusargs("state_bits_min=%d", state_bits_min)) state_bits_min = 2;
    if (!$value$plusargs("row_shift_min=%d", row_shift_min)) row_shift_min = 2;
    if (!$value$plusargs("row_shift_max=%d", row_shift_max)) row_shift_max = MAX_ROW_SHIFT;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    busy_mode = $value$plusargs("busy_from=%d", busy_from);
    if (!$value$plusargs("busy_len=%d", busy_to)) busy_to = 5000;
    busy_to += busy_from;
    if (!$value$plusargs("busy_bound=%d", busy_bound)) busy_bound = 200;
    if (!$value$plusargs("measure_from=%d", measure_from)) measure_from = 0;
    if (!$value$plusargs("measure_to=%d", measure_to)) measure_to = 64'h7FFF_FFFF_FFFF;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("class_err_pct=%d", class_err_pct)) class_err_pct = 0;
    if (!$value$plusargs("batch_repeat=%d", batch_repeat)) batch_repeat = 1;
    if (!$value$plusargs("round_hold=%d", round_hold)) round_hold = 300;
    par_l1 = $test$plusargs("par_l1");
    if (!$value$plusargs("start_pct=%d", start_pct)) start_pct = 25;
    if (!$value$plusargs("hot_keys=%s", hot_keys)) hot_keys = "reset";
    case_mode  = $value$plusargs("case_dir=%s", case_dir);
    both_slots = $test$plusargs("both_slots");
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        state_bits[s][g] = $urandom_range(state_bits_max, state_bits_min);
        row_shift[s][g] = (g < USED_GROUPS) ? $urandom_range(row_shift_max, row_shift_min) :
            MAX_ROW_SHIFT;
        start_state[s][g] = $urandom_range((1 << state_bits[s][g]) - 1);
        hot_state[s][g] = $urandom_range((1 << state_bits[s][g]) - 1);
        hot_valid[s][g] = $urandom_range(3) != 0;
        for (int r = 0; r < HOT_ROWS; r++) begin
          case (hot_keys)
            "same":   hot_key[s][g][r] = 0;
            "random": hot_key[s][g][r] = $urandom_range(NUM_CLASSES - 1);
            default:  hot_key[s][g][r] = 2 * (HOT_ROWS * g + r) + s;
          endcase
        end
      end
    end
    if (case_mode) load_case();
    set_descriptors();
    warp_threshold = 6'(threshold);
    oldest_bound   = 16'(oldest);
    $display(
        "tb_cluster: scenario %s, %0d threads, lengths to %0d, threshold %0d, oldest bound %0d",
        scenario, thread_total, max_len, threshold, oldest);

    // Take the thread count as a budget, so that the parity rounds stop only between rounds
    if (scenario == "parbusy") begin
      round_budget = thread_total;
      thread_total = 32'h7FFF_FFFF;
    end
  end

  // Reset the test state
  task automatic clear_state();
    free_pages.delete();
    for (int p = 0; p < NUM_PAGES; p++) free_pages.push_back(p);
    free_pages.shuffle();
    by_flow.delete();
    for (int l = 0; l < NUM_LANES; l++) begin
      credits[l]  = LANE_THREADS;
      freeable[l] = 0;
      for (int e = 0; e < LANE_THREADS; e++) by_entry[l][e] = null;
    end
    shared_out = 0;
  endtask

  // Group descriptors as the control unit exports them
  function automatic void set_descriptors();
    for (int s = 0; s < NUM_VSLOTS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_desc_t d;
        d = '0;
        d.table_base = table_base(s, g);
        d.state_bits = STATE_BITS_W'(state_bits[s][g]);
        d.row_shift = ROW_SHIFT_W'(row_shift[s][g]);
        d.start_state = state_t'(start_state[s][g]);
        d.class_map = class_map_addr(s, g);
        d.base_hash = line_hash(d.table_base[ADDR_W-1:LINE_OFFSET_W]);
        d.hot_state[1] = state_t'(hot_state[s][g]);
        d.hot_valid[1] = hot_valid[s][g];
        for (int r = 0; r < HOT_ROWS; r++) d.hot_key[r] = class_t'(hot_key[s][g][r]);
        group_desc[s][g] = d;
      end
    end
  endfunction

  // Load a slot through the commit sequencer
  task automatic commit(input int slot, output bit ok);
    commit_slot  <= 1'(slot);
    commit_start <= 1'b1;
    @(posedge clk);
    commit_start <= 1'b0;
    do @(posedge clk); while (!commit_done && !commit_fail);
    ok = commit_done;
    $display("tb_cluster: commit of slot %0d %s at cycle %0d", slot, ok ? "done" : "failed", cycle);
  endtask

  // Context clear answer
  always @(posedge clk) begin
    if (!rst_n) ctx_clear_done <= 1'b0;
    else ctx_clear_done <= ctx_clear_start;
  end

  // Line port of the commit sequencer, with one armed read error
  bit         cs_err_armed;
  line_addr_t cs_err_line;
  int         cs_errors_sent;
  l2_item_t   cs_pending     [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_pending.delete();
      cs_req_ready  <= 1'b0;
      cs_resp_valid <= 1'b0;
    end else begin
      if (cs_req_valid && cs_req_ready) begin
        l2_item_t it;
        it.req = cs_req;
        it.due = cycle + $urandom_range(30, 4);
        cs_pending.push_back(it);
      end
      cs_resp_valid <= 1'b0;
      if (cs_resp_ready || !cs_resp_valid) begin
        int pick;
        pick = -1;
        foreach (cs_pending[i]) if (pick < 0 && cs_pending[i].due <= cycle) pick = i;
        if (pick >= 0) begin
          l2_resp_t r;
          r.tag  = cs_pending[pick].req.tag;
          r.data = commit_line(cs_pending[pick].req.line);
          r.err  = cs_err_armed && cs_pending[pick].req.line == cs_err_line;
          if (r.err) cs_errors_sent++;
          cs_resp       <= r;
          cs_resp_valid <= 1'b1;
          cs_pending.delete(pick);
        end
      end
      cs_req_ready <= $urandom_range(99) < 80;
    end
  end

  // Case tables: memory image, slot 0 registers and traffic
  typedef struct {
    int           group;
    int unsigned  state;
    byte unsigned payload[$];
  } job_t;
  job_t jobs[$];

  task automatic load_case();
    int fd;
    string text;
    longint unsigned line;
    logic [511:0] data;
    int unsigned addr;
    int unsigned value;
    int unsigned profile[NUM_PROFILES];
    int unsigned flow_state[longint][MAX_FLOW_GROUPS];
    longint unsigned visits[NUM_GROUPS][int unsigned];
    int segments;

    fd = $fopen({case_dir, "/mem.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_cluster: cannot open %s/mem.txt", case_dir);
    while ($fgets(
        text, fd
    )) begin
      if ($sscanf(text, "%h %h", line, data) == 2) image[longint'(line)] = data;
    end
    $fclose(fd);

    foreach (profile[i]) profile[i] = 0;
    fd = $fopen({case_dir, "/regs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_cluster: cannot open %s/regs.txt", case_dir);
    while ($fgets(
        text, fd
    )) begin
      if ($sscanf(text, "%h %h", addr, value) != 2) continue;
      if (addr >= REG_GROUP_BASE && addr < REG_GROUP_BASE + GROUP_SLOT_STRIDE) begin
        int g;
        int field;
        g = (addr - REG_GROUP_BASE) / GROUP_STRIDE;
        field = (addr - REG_GROUP_BASE) % GROUP_STRIDE;
        case (field)
          GD_TBL_BASE_LO: case_base[g][31:0] = value;
          GD_TBL_BASE_HI: case_base[g][ADDR_W-1:32] = value[7:0];
          GD_TBL_CFG: begin
            state_bits[0][g] = value[4:0];
            row_shift[0][g]  = value[10:8];
          end
          GD_START_STATE: start_state[0][g] = value[23:0];
          GD_CLASS_MAP_LO: case_map[g][31:0] = value;
          GD_CLASS_MAP_HI: case_map[g][ADDR_W-1:32] = value[7:0];
          default: ;
        endcase
      end else if (addr >= REG_PROFILE_BASE && addr < REG_PROFILE_BASE + PROFILE_SLOT_STRIDE) begin
        profile[(addr-REG_PROFILE_BASE)/4] = value;
      end
    end
    $fclose(fd);

    // Walk every (segment, group) from the flow's state to find thread starts and visits
    fd = $fopen({case_dir, "/traffic.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_cluster: cannot open %s/traffic.txt", case_dir);
    segments = 0;
    while ($fgets(
        text, fd
    )) begin
      longint unsigned flow;
      int unsigned svc;
      int unsigned fstart;
      int unsigned fend;
      int unsigned len;
      string hex;
      int count;
      if ($sscanf(text, "%h %h %h %h %h %s", flow, svc, fstart, fend, len, hex) != 6) continue;
      if (len == 0) continue;
      segments++;
      count = (profile[svc] >> 16) & 7;
      for (int gi = 0; gi < count; gi++) begin
        job_t j;
        int g;
        int unsigned state;
        g = (profile[svc] >> (4 * gi)) & 15;
        if (fstart || !flow_state.exists(flow)) begin
          for (int k = 0; k < MAX_FLOW_GROUPS; k++)
          flow_state[flow][k] = start_state[0][(profile[svc]>>(4*k))&15];
        end
        state   = flow_state[flow][gi];
        j.group = g;
        j.state = state;
        for (int b = 0; b < len; b++) begin
          byte unsigned v;
          trans_t tr;
          int unsigned cls;
          v = hex.substr(2 * b, 2 * b + 1).atohex();
          j.payload.push_back(v);
          if (visits[g].exists(state)) visits[g][state]++;
          else visits[g][state] = 1;
          cls = class_of(0, g, v);
          tr = trans_t'(word_at(case_base[g] | (addr_t'(state) << (row_shift[0][g] + 2)) |
                                (addr_t'(cls) << 2)));
          state = tr.next_state;
        end
        flow_state[flow][gi] = state;
        jobs.push_back(j);
      end
    end
    $fclose(fd);

    // Name the most visited state after the start state as each group's hot state
    for (int g = 0; g < NUM_GROUPS; g++) begin
      longint unsigned best;
      longint unsigned total;
      int unsigned st;
      best = 0;
      total = 0;
      hot_valid[0][g] = 0;
      if (visits[g].first(st)) begin
        do begin
          total += visits[g][st];
          if (st != start_state[0][g] && visits[g][st] > best) begin
            best = visits[g][st];
            hot_state[0][g] = st;
            hot_valid[0][g] = 1;
          end
        end while (visits[g].next(
            st
        ));
      end
      if (total > 0) begin
        $display(
            "tb_cluster: group %0d: %0d states, %0d rows of %0d entries, start row %0.3f and state %0d %0.3f of steps",
            g, 1 << state_bits[0][g], visits[g].num(), 1 << row_shift[0][g], real'(visits[g].exists(
            start_state[0][g]) ? visits[g][start_state[0][g]] : 0) / real'(total), hot_state[0][g],
            real'(best) / real'(total));
      end
    end
    if (both_slots) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        state_bits[1][g]  = state_bits[0][g];
        row_shift[1][g]   = row_shift[0][g];
        start_state[1][g] = start_state[0][g];
        hot_state[1][g]   = hot_state[0][g];
        hot_valid[1][g]   = hot_valid[0][g];
      end
    end
    if (thread_total > jobs.size()) thread_total = jobs.size();
    $display("tb_cluster: case %s: %0d lines, %0d segments, %0d threads used of %0d", case_dir,
             image.num(), segments, thread_total, jobs.size());
  endtask

  // Creation driver
  int         batch_left;
  int         repeat_left;
  int         batch_slot;
  int         batch_group;
  int         batch_state;
  int         batch_len;
  thread_c    batch_first;
  bit         creating;
  bit         hot_first;

  // A hot-line batch starts one step before its group's start state, on a cluster that holds no
  // thread. Its first step reads one cold L1 line, whose fill is held until all 32 threads of the
  // batch have parked on it, so the fill wakes every lane in one cycle and the next warp is formed
  // from all 32 threads at the start state. Threads become ready one or two a cycle as their
  // windows arrive, and each ready thread joins or forms a warp at once, so a batch that started
  // at the start state would take its first hot steps one thread at a time.
  int         batch_byte;
  thread_c    batch_threads   [$];
  bit         l2_hold;
  line_addr_t l2_hold_line;
  logic       l2_hold_slot;
  bit         l2_lines_seen   [longint];
  int         hot_cold_starts;
  int         hot_held_fills;

  function automatic longint line_key(input logic slot, input line_addr_t line);
    return (longint'(slot) << ($bits(line_addr_t))) | longint'(line);
  endfunction

  // Find a state that is not hot and a byte whose step from it goes to the start state, in a
  // random (slot, group), preferring lines that the L2 has never been asked for
  function automatic bit pick_cold_start(output int slot, output int group, output int state,
                                         output int first_byte);
    int pairs [$];
    bit found;
    found = 0;
    for (int i = 0; i < NUM_VSLOTS * USED_GROUPS; i++) pairs.push_back(i);
    pairs.shuffle();
    foreach (pairs[i]) begin
      int s;
      int g;
      int byte_of[NUM_CLASSES];
      int cand_state[$];
      int cand_byte[$];
      bit cand_fresh[$];
      int fresh[$];
      int k;
      s = pairs[i] / USED_GROUPS;
      g = pairs[i] % USED_GROUPS;
      foreach (byte_of[c]) byte_of[c] = -1;
      for (int b = 255; b >= 0; b--) begin
        int unsigned c;
        c = class_of(s, g, b);
        if (c < NUM_CLASSES) byte_of[c] = b;
      end
      for (int st = 0; st < (1 << state_bits[s][g]); st++) begin
        if (is_hot_state(s, g, st)) continue;
        for (int c = 0; c < (1 << row_shift[s][g]) && c < NUM_CLASSES; c++) begin
          addr_t  addr;
          trans_t tr;
          if (byte_of[c] < 0) continue;
          addr = table_base(s, g) | (addr_t'(st) << (row_shift[s][g] + 2)) | (addr_t'(c) << 2);
          if (line_error(1'(s), addr[ADDR_W-1:LINE_OFFSET_W])) continue;
          tr = trans_t'(word_at(addr));
          if (int'(tr.next_state) != start_state[s][g]) continue;
          cand_state.push_back(st);
          cand_byte.push_back(byte_of[c]);
          cand_fresh.push_back(!l2_lines_seen.exists(line_key(1'(s), addr[ADDR_W-1:LINE_OFFSET_W])
                               ));
        end
      end
      foreach (cand_fresh[j]) if (cand_fresh[j]) fresh.push_back(j);
      if (fresh.size() > 0) begin
        k = fresh[$urandom_range(fresh.size()-1)];
      end else if (cand_state.size() > 0 && !found) begin
        k = $urandom_range(cand_state.size() - 1);
      end else begin
        continue;
      end
      slot = s;
      group = g;
      state = cand_state[k];
      first_byte = cand_byte[k];
      found = 1;
      if (fresh.size() > 0) return 1;
    end
    return found;
  endfunction

  // MSHR-busy parity rounds
  // Three batches read one word of a fresh line, and every fill of the line stores that word
  // with wrong parity. The second batch reads it in thin warps, so that failed reads convert
  // and join. The third reads it while the L2 holds its answers and one-byte misses take every
  // MSHR.
  localparam int ROUND_TIMEOUT = 5000;

  function automatic addr_t step_addr(input int slot, input int group, input int unsigned state,
                                      input int unsigned cls);
    return table_base(slot, group) | (addr_t'(state) << (row_shift[slot][group] + 2))
        | (addr_t'(cls) << 2);
  endfunction

  // Choose a cold state and bytes whose walk has no error, whose first line is fresh and whose
  // later lines stay out of the first line's L1 set
  function automatic bit round_pick_line();
    for (int attempt = 0; attempt < 200; attempt++) begin
      int           s;
      int           g;
      int unsigned  state;
      int           len;
      byte unsigned bytes[$];
      bit           ok;
      line_addr_t   first;
      int           word;
      int unsigned  start;
      s = $urandom_range(1);
      g = $urandom_range(USED_GROUPS - 1);
      start = $urandom_range((1 << state_bits[s][g]) - 1);
      if (is_hot_state(s, g, start)) continue;
      len = $urandom_range(max_len, 1);
      bytes.delete();
      for (int i = 0; i < len; i++) bytes.push_back(8'($urandom));
      state = start;
      ok = 1;
      for (int i = 0; i < len && ok; i++) begin
        int unsigned cls;
        addr_t       a;
        line_addr_t  ln;
        trans_t      tr;
        cls = class_of(s, g, bytes[i]);
        if ((cls >> row_shift[s][g]) != 0) begin
          ok = 0;
          break;
        end
        a  = step_addr(s, g, state, cls);
        ln = a[ADDR_W-1:LINE_OFFSET_W];
        if (i == 0) begin
          first = ln;
          word  = int'(a[LINE_OFFSET_W-1:2]);
          if (l2_lines_seen.exists(line_key(1'(s), ln))) ok = 0;
        end else if (!is_hot_state(s, g, state) && ln != first
                     && l1_set_key(ln) == l1_set_key(first)) begin
          ok = 0;
        end
        if (!is_hot_state(s, g, state) && line_error(1'(s), ln)) ok = 0;
        tr = trans_t'(word_at(a));
        if ((int'(tr.next_state) >> state_bits[s][g]) != 0) ok = 0;
        state = tr.next_state;
      end
      if (!ok) continue;
      round_slot    = s;
      round_group   = g;
      round_state   = int'(start);
      round_payload = bytes;
      round_key     = line_key(1'(s), first);
      round_word    = word;
      round_set     = l1_set_key(first);
      return 1;
    end
    return 0;
  endfunction

  // Choose a one-byte step that misses on a fresh line outside the round line's L1 set
  function automatic bit round_pick_load(output int slot, output int group, output int state,
                                         output byte unsigned value);
    for (int attempt = 0; attempt < 200; attempt++) begin
      int unsigned cls;
      addr_t       a;
      line_addr_t  ln;
      longint      key;
      trans_t      tr;
      slot  = $urandom_range(1);
      group = $urandom_range(USED_GROUPS - 1);
      state = $urandom_range((1 << state_bits[slot][group]) - 1);
      value = 8'($urandom);
      if (is_hot_state(slot, group, state)) continue;
      cls = class_of(slot, group, value);
      if ((cls >> row_shift[slot][group]) != 0) continue;
      a   = step_addr(slot, group, state, cls);
      ln  = a[ADDR_W-1:LINE_OFFSET_W];
      key = line_key(1'(slot), ln);
      if (l2_lines_seen.exists(key) || round_lines.exists(key) || l1_set_key(ln) == round_set
          || line_error(1'(slot), ln)) begin
        continue;
      end
      tr = trans_t'(word_at(a));
      if ((int'(tr.next_state) >> state_bits[slot][group]) != 0) continue;
      round_lines[key] = 1;
      return 1;
    end
    return 0;
  endfunction

  // Step the round and name the next thread to create, if any
  task automatic round_next(output bit go, output int lane, output int slot, output int group,
                            output int st, output int len, output byte unsigned payload[$]);
    go = 0;
    case (round_phase)
      ROUND_IDLE: begin
        if (finished < created || l2_freeze) return;
        if (created >= round_budget) begin
          thread_total = created;
          return;
        end
        if (!round_pick_line()) begin
          fail("no fresh line found for a parity round");
          thread_total = created;
          return;
        end
        round_lines.delete();
        round_lines[round_key] = 1;
        round_arm   = 1;
        round_left  = NUM_LANES;
        round_since = cycle;
        round_phase = ROUND_FIRST;
        $display("tb_cluster: %0d: round %0d on line %0h word %0d, L1 set %0d, %0d bytes", cycle,
                 rounds_done + rounds_skipped, round_key, round_word, round_set,
                 round_payload.size());
      end
      ROUND_WAIT_BAD: begin
        if (!bad_word.exists(round_key)) begin
          if (cycle - round_since > ROUND_TIMEOUT) begin
            fail($sformatf("line %0h of the round never stored its word with wrong parity",
                           round_key));
            round_arm   = 0;
            round_phase = ROUND_IDLE;
            rounds_skipped++;
          end
          return;
        end
        round_left  = NUM_LANES;
        round_phase = ROUND_AGAIN;
      end
      ROUND_SETTLE: begin
        if (finished < created || par_pending) return;
        round_arm = 0;
        if (!bad_word.exists(round_key)) begin
          $display("tb_cluster: %0d: line %0h left the L1 clean, round skipped", cycle, round_key);
          round_phase = ROUND_IDLE;
          rounds_skipped++;
          return;
        end
        l2_freeze   = 1;
        round_loads = 0;
        round_since = cycle;
        round_phase = ROUND_LOAD;
        return;
      end
      ROUND_LOAD: begin
        if (mshrs_pending == L1_MSHRS) begin
          $display("tb_cluster: %0d: every MSHR busy after %0d one-byte threads", cycle,
                   round_loads);
          round_left  = NUM_LANES;
          round_phase = ROUND_BUSY;
        end else if (cycle - round_since > ROUND_TIMEOUT) begin
          fail($sformatf("only %0d MSHRs busy after %0d one-byte threads", mshrs_pending,
                         round_loads));
          l2_freeze   = 0;
          round_phase = ROUND_IDLE;
          rounds_skipped++;
          return;
        end else if (round_loads < 3 * L1_MSHRS) begin
          byte unsigned value;
          for (int i = 0; i < NUM_LANES && !go; i++) begin
            lane = (round_load_lane + i) % NUM_LANES;
            go = credits[lane] > 0;
          end
          if (!go || free_pages.size() == 0) begin
            go = 0;
            return;
          end
          go = round_pick_load(slot, group, st, value);
          if (!go) return;
          round_load_lane = (lane + 1) % NUM_LANES;
          round_loads++;
          len = 1;
          payload.delete();
          payload.push_back(value);
          return;
        end else begin
          return;
        end
      end
      ROUND_HOLD: begin
        if (cycle - round_since < round_hold) return;
        l2_freeze = 0;
        rounds_done++;
        round_phase = ROUND_IDLE;
        return;
      end
      default: ;
    endcase

    // Create the batch's readers, one per lane in lane order
    lane = NUM_LANES - round_left;
    if (credits[lane] == 0 || free_pages.size() == 0) return;
    go      = 1;
    slot    = round_slot;
    group   = round_group;
    st      = round_state;
    len     = round_payload.size();
    payload = round_payload;
    round_left--;
    if (round_left == 0) begin
      round_since = cycle;
      case (round_phase)
        ROUND_FIRST: round_phase = ROUND_WAIT_BAD;
        ROUND_AGAIN: round_phase = ROUND_SETTLE;
        default:     round_phase = ROUND_HOLD;
      endcase
    end
  endtask

  task automatic next_create();
    thread_c t;
    int lane;
    int slot;
    int group;
    int len;
    int st;
    byte unsigned payload[$];
    create_valid <= 1'b0;
    if (!creating || created >= thread_total) return;
    if (max_live > 0 && created - finished >= max_live) return;
    if (scenario == "sameline" || scenario == "hotline") begin
      if (batch_left == 0 && repeat_left > 0) begin
        for (int l = 0; l < NUM_LANES; l++) if (credits[l] == 0) return;
        batch_left = NUM_LANES;
        repeat_left--;
      end else if (batch_left == 0) begin
        for (int l = 0; l < NUM_LANES; l++) if (credits[l] == 0) return;
        if (scenario == "hotline" && finished < created) return;
        batch_left  = NUM_LANES;
        repeat_left = batch_repeat - 1;
        batch_slot  = $urandom_range(1);
        batch_group = $urandom_range(USED_GROUPS - 1);
        batch_byte  = -1;
        // Keep the line test on the L1, and the hot line test on the start row, which the hot
        // line batch reaches after one step on the L1 (the start state itself if no group has
        // a step into it)
        if (scenario == "hotline") begin
          int s;
          int g;
          int st;
          int b;
          batch_state = start_state[batch_slot][batch_group];
          if (pick_cold_start(s, g, st, b)) begin
            addr_t addr;
            batch_slot = s;
            batch_group = g;
            batch_state = st;
            batch_byte = b;
            addr = table_base(s, g) | (addr_t'(st) << (row_shift[s][g] + 2)) |
                (addr_t'(class_of(s, g, b)) << 2);
            l2_hold = 1;
            l2_hold_line = addr[ADDR_W-1:LINE_OFFSET_W];
            l2_hold_slot = 1'(s);
            hot_cold_starts++;
          end
          batch_threads.delete();
        end else begin
          do batch_state = $urandom_range((1 << state_bits[batch_slot][batch_group]) - 1);
              while (is_hot_state(batch_slot, batch_group, batch_state) &&
                     (1 << state_bits[batch_slot][batch_group]) > 2);
        end
        batch_len = $urandom_range(max_len, 1);
        if (batch_byte >= 0 && batch_len < 2) batch_len = 2;
        batch_first = null;
      end
      lane = NUM_LANES - batch_left;
      if (credits[lane] == 0) return;
      slot = batch_slot;
      group = batch_group;
      st = batch_state;
      len = batch_len;
    end else if (scenario == "parbusy") begin
      bit go;
      round_next(go, lane, slot, group, st, len, payload);
      if (!go) return;
    end else begin
      lane = -1;
      for (int i = 0; i < NUM_LANES; i++) begin
        int l;
        l = (next_lane + i) % NUM_LANES;
        if (lane < 0 && credits[l] > 0) lane = l;
      end
      if (lane < 0) return;
      next_lane = (lane + 1) % NUM_LANES;
      if (case_mode) begin
        slot = both_slots ? created % 2 : 0;
        group = jobs[created].group;
        st = jobs[created].state;
        len = jobs[created].payload.size();
      end else begin
        int pick;
        slot  = $urandom_range(1);
        group = $urandom_range(USED_GROUPS - 1);
        pick  = $urandom_range(99);
        if (hot_first || pick < start_pct) st = start_state[slot][group];
        else if (pick < start_pct + 10 && hot_valid[slot][group]) st = hot_state[slot][group];
        else st = $urandom_range((1 << state_bits[slot][group]) - 1);
        hot_first = 0;
        len = ($urandom_range(3) == 0) ? $urandom_range(40, 1) : $urandom_range(max_len, 1);
      end
    end
    if (free_pages.size() < (len + PAGE_BYTES - 1) / PAGE_BYTES) return;
    if (case_mode) payload = jobs[created].payload;
    if (scenario == "hotline" && batch_first == null && batch_byte >= 0) begin
      for (int i = 0; i < len; i++) payload.push_back(i == 0 ? 8'(batch_byte) : 8'($urandom));
    end
    t = make_thread(lane, slot, group, st, len, batch_first, payload);
    if (par_l1 && batch_first == null && repeat_left == batch_repeat - 1) begin
      par_first_set_fresh = made_first_fresh;
      par_group_first = t;
      arm_l1_injection();
    end
    if (scenario == "sameline" || scenario == "hotline") begin
      if (batch_first == null) batch_first = t;
      batch_left--;
    end
    by_flow[created] = t;
    created++;
    credits[lane]--;
    create_rec   <= t.rec;
    create_valid <= 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      create_valid <= 1'b0;
    end else begin
      if (create_valid && create_ready) begin
        thread_c t;
        int e;
        t = by_flow[int'(create_rec.flow_id)];
        e = int'(dut.free_entry[create_rec.lane]);
        if (by_entry[t.lane][e] != null && !by_entry[t.lane][e].counted_free) begin
          fail($sformatf("lane %0d entry %0d reused before it was freed", t.lane, e));
        end
        t.entry = e;
        by_entry[t.lane][e] = t;
        if (scenario == "hotline") batch_threads.push_back(t);
        next_create();
      end else if (!create_valid) begin
        next_create();
      end
    end
  end

  // Issue monitor: every issued step must be the thread's next byte, in order
  always @(posedge clk) begin
    if (rst_n) begin
      int lanes;
      bit same;
      lanes = 0;
      same  = 1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (dut.issue_valid[l]) begin
          issue_t is;
          thread_c t;
          int k;
          is = dut.u_xpipe.s1_issue[l];
          lanes++;
          if (is.svec.state != dut.u_xpipe.s1_issue[0].svec.state || is.cls != dut.u_xpipe.s1_issue[0].cls
              || is.table_base != dut.u_xpipe.s1_issue[0].table_base)
            same = 0;
          t = by_entry[l][is.entry];
          if (t == null) begin
            fail($sformatf("lane %0d issued unknown entry %0d", l, is.entry));
            continue;
          end
          k = int'(is.svec.offset);
          if (k >= t.state_at.size()) begin
            fail($sformatf("thread %0d issued offset %0d past its end", t.id, k));
            continue;
          end
          if (k < t.last_issue) fail($sformatf("thread %0d stepped back to %0d", t.id, k));
          if (is.svec.state != state_t'(t.state_at[k])) begin
            fail($sformatf(
                 "thread %0d offset %0d state %0h expected %0h",
                 t.id,
                 k,
                 is.svec.state,
                 t.state_at[k]
                 ));
          end
          if (is.cls != class_t'(t.class_at[k])) begin
            fail($sformatf(
                 "thread %0d offset %0d class %0d expected %0d", t.id, k, is.cls, t.class_at[k]));
          end
          if (is.table_base != t.rec.table_base || is.row_shift != t.rec.row_shift
              || is.base_hash != t.rec.base_hash || is.svec.group != t.rec.svec.group) begin
            fail($sformatf("thread %0d issued with wrong table fields", t.id));
          end
          t.last_issue = k;
        end
      end
      if (lanes == NUM_LANES && same) full_same_warps++;
      if (dut.result_valid == '1) begin
        bit all_parked;
        all_parked = 1;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (dut.result[l].outcome != STEP_PARKED) all_parked = 0;
        end
        if (all_parked) full_parked_warps++;
      end
      if (cycle >= measure_from && cycle < measure_to) begin
        issue_lanes_sum += lanes;
        active_cycles++;
        useful_sum += stats.useful_steps;
        loser_sum += stats.losers;
        miss_sum += stats.misses;
      end
      fetch_sum += stats.window_fetch;
      table_err_sum += stats.table_errs;
      read_err_sum += stats.table_read_errs;

      // Note lanes that end two steps on table errors at once, and wakes not taken
      for (int l = 0; l < NUM_LANES; l++) begin
        if (dut.s5_we[l] && dut.s5_wsvec[l].err && dut.wake_fire[l] && dut.wake_wsvec[l].err
            && !dut.wake[l].err) begin
          two_table_errs++;
        end
        if (dut.wake_valid[l] && !dut.wake_fire[l]) wakes_back++;
        if (dut.s5_we[l] && dut.s5_wsvec[l].err) s5_table_errs++;
        if (dut.wake_fire[l] && dut.wake_wsvec[l].err && !dut.wake[l].err) wake_table_errs++;
      end
      if (stats.mshr_full) mshr_full_cycles++;
      if (dut.u_sched.oldest_pick) oldest_picks++;
      if (dut.u_sched.switch_out && dut.stay != '0) switch_outs++;
    end
  end

  // Count window ends by how the next window was found
  logic [NUM_LANES-1:0] cross_in_slot;
  logic [NUM_LANES-1:0] late_window;
  logic [NUM_LANES-1:0] window_wait;
  logic [NUM_LANES-1:0] prefetch_taken;
  longint               cross_in_slot_sum;
  longint               late_window_sum;
  longint               window_wait_sum;
  longint               prefetch_sum;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_window_end
    assign cross_in_slot[l] = dut.g_lane[l].u_queue.s5_cross;
    assign late_window[l] = dut.s5_to_fetch[l] && dut.g_lane[l].u_queue.s5_window_there;
    assign window_wait[l] = dut.s5_to_fetch[l] && !dut.g_lane[l].u_queue.s5_window_there;
    assign prefetch_taken[l] = dut.fetch_taken[l]
        && !dut.g_lane[l].u_queue.wait_bits[dut.fetch_entry[l]];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cross_in_slot_sum <= 0;
      late_window_sum <= 0;
      window_wait_sum <= 0;
      prefetch_sum <= 0;
    end else begin
      cross_in_slot_sum <= cross_in_slot_sum + $countones(cross_in_slot);
      late_window_sum <= late_window_sum + $countones(late_window);
      window_wait_sum <= window_wait_sum + $countones(window_wait);
      prefetch_sum <= prefetch_sum + $countones(prefetch_taken);
    end
  end

  // Ready wait bound
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_wait
    int wait_cycles[LANE_THREADS];
    always @(posedge clk) begin
      for (int e = 0; e < LANE_THREADS; e++) begin
        if (!rst_n || !dut.g_lane[l].u_queue.ready_bits[e]) begin
          wait_cycles[e] = 0;
        end else begin
          wait_cycles[e]++;
          if (wait_cycles[e] > max_ready_wait) max_ready_wait = wait_cycles[e];
          if (wait_cycles[e] == READY_WAIT_BOUND + 1) begin
            fail($sformatf(
                 "lane %0d entry %0d ready for more than %0d cycles", l, e, READY_WAIT_BOUND));
          end
        end
      end
    end
  end

  // MSHR-full hold: a miss that found every MSHR busy leaves its thread out
  // of the ready FIFO, and the thread is not issued until it is released,
  // which happens only after a cycle with a free MSHR
  longint held_events;
  longint held_releases;
  longint held_longest;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_hold
    bit     held      [LANE_THREADS];
    longint held_at   [LANE_THREADS];
    int     free_last;
    always @(posedge clk) begin
      automatic int free_now = 0;
      for (int m = 0; m < L1_MSHRS; m++) begin
        if (dut.u_xpipe.u_mshr.state_r[m] == 0) free_now++;
      end
      if (!rst_n) begin
        foreach (held[e]) held[e] = 0;
        free_last = L1_MSHRS;
      end else begin
        if (dut.issue_valid[l] && held[int'(dut.u_xpipe.s1_issue[l].entry)]) begin
          fail($sformatf(
               "lane %0d entry %0d issued while held for an MSHR", l, dut.u_xpipe.s1_issue[l].entry
               ));
        end
        if (dut.g_lane[l].u_queue.unhold_valid) begin
          automatic int e = int'(dut.g_lane[l].u_queue.unhold_entry);
          if (!held[e]) fail($sformatf("lane %0d entry %0d released without a hold", l, e));
          if (free_last == 0) begin
            fail($sformatf("lane %0d entry %0d released while every MSHR was busy", l, e));
          end
          held[e] = 0;
          held_releases++;
          if (cycle - held_at[e] > held_longest) held_longest = cycle - held_at[e];
        end
        if (dut.s5_lane_valid[l] && dut.s5_to_held[l]) begin
          automatic int e = int'(dut.result[l].entry);
          held[e] = 1;
          held_at[e] = cycle;
          held_events++;
        end
        free_last = free_now;
      end
    end
  end

  // Payload buffer model with a fixed latency per port
  logic      pb_valid[WIN_PORTS][PB_LATENCY];
  win_resp_t pb_data [WIN_PORTS][PB_LATENCY];

  for (genvar p = 0; p < WIN_PORTS; p++) begin : g_pb
    assign win_resp_valid[p] = pb_valid[p][PB_LATENCY-1];
    assign win_resp[p] = pb_data[p][PB_LATENCY-1];

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < PB_LATENCY; i++) pb_valid[p][i] <= 1'b0;
        win_req_ready[p] <= 1'b0;
      end else begin
        win_resp_t r;
        r = '0;
        if (win_req_valid[p] && win_req_ready[p]) begin
          int lane;
          int entry;
          int off;
          thread_c t;
          lane = int'(win_req[p].tag[WIN_TAG_W-1:ENTRY_W]);
          entry = int'(win_req[p].tag[ENTRY_W-1:0]);
          t = by_entry[lane][entry];
          if (t == null) begin
            fail($sformatf("window request for unknown lane %0d entry %0d", lane, entry));
          end else begin
            off = t.fetch_offset;
            if (off >= int'(t.rec.len)) begin
              fail($sformatf("thread %0d fetched a window at %0d, past its end at %0d", t.id, off,
                             t.rec.len));
            end
            if (int'(win_req[p].offset) != off % PAGE_BYTES
                || int'(win_req[p].cur_page) != t.pages[off/PAGE_BYTES]
                || (off / PAGE_BYTES + 1 < t.pages.size()
                    && int'(win_req[p].next_page) != t.pages[off/PAGE_BYTES+1])) begin
              fail($sformatf(
                   "thread %0d window at %0d: offset %0d pages %0d %0d",
                   t.id,
                   off,
                   win_req[p].offset,
                   win_req[p].cur_page,
                   win_req[p].next_page
                   ));
            end
            t.fetch_offset += WINDOW_BYTES;
            t.fetches++;
          end
          for (int i = 0; i < WINDOW_BYTES; i++) begin
            int pos;
            pos = int'(win_req[p].offset) + i;
            r.data[8*i+:8] = (pos < PAGE_BYTES) ? page_mem[win_req[p].cur_page][pos]
                                                : page_mem[win_req[p].next_page][pos-PAGE_BYTES];
          end
          r.tag = win_req[p].tag;
          r.next_link = page_link[win_req[p].next_page];
        end
        pb_valid[p][0] <= win_req_valid[p] && win_req_ready[p];
        pb_data[p][0]  <= r;
        for (int i = 1; i < PB_LATENCY; i++) begin
          pb_valid[p][i] <= pb_valid[p][i-1];
          pb_data[p][i]  <= pb_data[p][i-1];
        end
        win_req_ready[p] <= $urandom_range(99) < win_ready_pct;
      end
    end
  end

  // L2 model with per-bank input queues, credits, random latency and order
  // A request waits in its bank's queue for a few cycles before the bank takes it
  // and returns its credit. In the busy-bank mode one bank takes nothing for a
  // stretch of cycles, and while frozen for a parity round no answer leaves.
  l2_item_t l2_pending    [       $];
  l2_item_t l2_in_queue   [L2_BANKS] [$];
  int       l2_credits    [L2_BANKS];
  int       l2_open_wait;
  int       busy_bank;
  int       alloc_per_bank[L2_BANKS];

  function automatic bit bank_held(input int bank);
    return busy_mode && bank == busy_bank && cycle >= busy_from && cycle < busy_to;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      l2_pending.delete();
      for (int b = 0; b < L2_BANKS; b++) begin
        l2_in_queue[b].delete();
        l2_credits[b] = L2_IN_DEPTH;
      end
      l2_open_wait = 3;
      l2_req_open   <= 1'b0;
      l2_req_credit <= '0;
      l2_resp_valid <= 1'b0;
    end else begin
      logic [L2_BANKS-1:0] credit;
      if (l2_open_wait > 0) l2_open_wait--;
      l2_req_open <= l2_open_wait == 0;
      if (l2_req_valid) begin
        l2_item_t it;
        int bank;
        bank = int'(l2_bank_of(l2_req.line));
        if (!l2_req_open) fail("line request before the L2 is open");
        if (l2_credits[bank] == 0) begin
          fail($sformatf("line request to L2 bank %0d without a credit", bank));
        end else begin
          l2_credits[bank]--;
        end
        it.req = l2_req;
        it.due = cycle + $urandom_range(4, 1);
        l2_in_queue[bank].push_back(it);
        l2_lines_seen[line_key(l2_req.slot, l2_req.line)] = 1;
      end
      credit = '0;
      for (int b = 0; b < L2_BANKS; b++) begin
        if (!bank_held(
                b
            ) && l2_in_queue[b].size() > 0 && l2_in_queue[b][0].due <= cycle && $urandom_range(
                99
            ) < l2_ready_pct) begin
          l2_item_t it;
          it = l2_in_queue[b].pop_front();
          it.due = cycle + $urandom_range(l2_max, l2_min);
          l2_pending.push_back(it);
          l2_credits[b]++;
          credit[b] = 1'b1;
        end
      end
      l2_req_credit <= credit;
      if (!l2_resp_valid || l2_resp_ready) begin
        int pick;
        int seen;
        pick = -1;
        seen = 0;
        foreach (l2_pending[i]) begin
          if (l2_pending[i].due <= cycle && !l2_freeze
              && !(l2_hold && l2_pending[i].req.line == l2_hold_line
                   && l2_pending[i].req.slot == l2_hold_slot)) begin
            seen++;
            if ($urandom_range(seen - 1) == 0) pick = i;
          end
        end
        l2_resp_valid <= 1'b0;
        if (pick >= 0) begin
          l2_resp_t r;
          l2_req_t  q;
          q = l2_pending[pick].req;
          r.tag = q.tag;
          r.err = line_error(q.slot, q.line);
          for (int w = 0; w < LINE_WORDS; w++) begin
            r.data[WORD_W*w+:WORD_W] = word_at({q.line, 6'(4 * w)});
          end
          l2_resp <= r;
          l2_resp_valid <= 1'b1;
          l2_pending.delete(pick);
        end
      end
    end
  end

  // Busy-bank check: time every miss from its MSHR to its answer
  // The held bank is the one that took the most misses before the hold. While it is
  // held, every miss to another bank must be answered within busy_bound cycles.
  longint miss_at             [L1_MSHRS];
  int     miss_bank           [L1_MSHRS];
  bit     miss_out            [L1_MSHRS];
  bit     miss_late           [L1_MSHRS];
  int     busy_other_answered;
  int     busy_other_max_wait;
  int     busy_held_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < L1_MSHRS; m++) miss_out[m] = 0;
    end else begin
      int held;
      if (l2_resp_valid && l2_resp_ready) begin
        int m;
        longint wait_cycles;
        m = int'(l2_resp.tag);
        wait_cycles = cycle - miss_at[m];
        if (busy_mode && miss_bank[m] != busy_bank && miss_at[m] >= busy_from && cycle < busy_to) begin
          busy_other_answered++;
          if (wait_cycles > busy_other_max_wait) busy_other_max_wait = int'(wait_cycles);
        end
        miss_out[m] = 0;
      end
      if (dut.u_xpipe.u_mshr.i_alloc_valid) begin
        int m;
        m = int'(dut.u_xpipe.u_mshr.o_free_id);
        miss_at[m] = cycle;
        miss_bank[m] = int'(l2_bank_of(dut.u_xpipe.u_mshr.i_alloc_line));
        miss_out[m] = 1;
        miss_late[m] = 0;
        if (cycle < busy_from) alloc_per_bank[miss_bank[m]]++;
      end
      if (busy_mode && cycle == busy_from) begin
        busy_bank = 0;
        for (int b = 1; b < L2_BANKS; b++) begin
          if (alloc_per_bank[b] > alloc_per_bank[busy_bank]) busy_bank = b;
        end
        $display(
            "tb_cluster: L2 bank %0d, with %0d of the misses so far, held from cycle %0d to %0d",
            busy_bank, alloc_per_bank[busy_bank], busy_from, busy_to);
      end
      held = 0;
      for (int m = 0; m < L1_MSHRS; m++) begin
        if (busy_mode && miss_out[m] && cycle >= busy_from && cycle < busy_to) begin
          if (miss_bank[m] == busy_bank) begin
            held++;
          end else if (miss_at[m] >= busy_from && cycle - miss_at[m] > busy_bound && !miss_late[m]) begin
            miss_late[m] = 1;
            fail($sformatf(
                 "miss of MSHR %0d to L2 bank %0d unanswered after %0d cycles while bank %0d is held",
                 m,
                 miss_bank[m],
                 busy_bound,
                 busy_bank
                 ));
          end
        end
      end
      if (held > busy_held_max) busy_held_max = held;
    end
  end

  // Match-side model: check records, then release their pool entries
  // With release_after_parked a record is not released while the thread
  // entry of the same number in the next lane is parked or held. That thread
  // stands for the slowest group of the record's flow, which the merge waits
  // for before the record's events leave.
  typedef struct {
    pool_release_t rel;
    longint        due;
  } release_item_t;
  release_item_t releases[$];
  logic [LANE_THREADS-1:0] parked_seen[NUM_LANES];
  longint parked_waits;

  always @(negedge clk) begin
    for (int l = 0; l < NUM_LANES; l++) parked_seen[l] = rst_n ? dut.parked[l] : '0;
  end

  function automatic bit partner_parked(input pool_release_t rel);
    return release_after_parked
        && parked_seen[(int'(rel.tid.lane) + 1) % NUM_LANES][rel.tid.entry];
  endfunction

  task automatic note_free(input thread_c t);
    if (t.marker_seen && !t.reserve_out && !t.counted_free) begin
      t.counted_free = 1;
      freeable[t.lane]++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_ready  <= 1'b0;
      release_valid <= 1'b0;
      releases.delete();
    end else begin
      release_valid <= 1'b0;
      if (accept_valid && accept_ready) begin
        thread_c t;
        exp_rec_t e;
        release_item_t ri;
        accepts_seen++;
        if (!by_flow.exists(int'(accept_rec.flow_id))) begin
          fail($sformatf("record for unknown flow %0d", accept_rec.flow_id));
        end else begin
          t = by_flow[int'(accept_rec.flow_id)];
          if (t.exp.size() == 0) begin
            fail($sformatf("thread %0d sent a record after its last", t.id));
          end else begin
            e = t.exp.pop_front();
            if (accept_rec.last && accept_rec.err) begin
              if (e.fill_err) fill_err_markers++;
              else terr_markers++;
            end
            if (accept_rec.accept != e.accept || accept_rec.last != e.last
                || accept_rec.err != e.err || int'(accept_rec.seg_offset) != e.seg_offset
                || (!e.err && (accept_rec.state != state_t'(e.state) || accept_rec.list != e.list))) begin
              fail($sformatf(
                   "thread %0d record a%0d l%0d e%0d off %0d state %0h, expected a%0d l%0d e%0d off %0d state %0h",
                   t.id,
                   accept_rec.accept,
                   accept_rec.last,
                   accept_rec.err,
                   accept_rec.seg_offset,
                   accept_rec.state,
                   e.accept,
                   e.last,
                   e.err,
                   e.seg_offset,
                   e.state
                   ));
            end
          end
          if (accept_rec.tid.cluster != '0 || int'(accept_rec.tid.lane) != t.lane
              || int'(accept_rec.tid.entry) != t.entry || accept_rec.ctx_idx != t.rec.ctx_idx
              || accept_rec.flow_base != t.rec.flow_base || accept_rec.seq != t.rec.seq
              || accept_rec.seg_id != t.rec.seg_id || accept_rec.group_mask != t.rec.group_mask
              || accept_rec.group != t.rec.svec.group || accept_rec.gidx != t.rec.svec.gidx
              || accept_rec.slot != t.rec.svec.slot || accept_rec.rescan != t.rec.svec.rescan) begin
            fail($sformatf("thread %0d record carries wrong thread fields", t.id));
          end
          if (accept_rec.reserve) begin
            if (t.reserve_out) fail($sformatf("thread %0d took its reserve twice", t.id));
            t.reserve_out = 1;
          end else begin
            shared_out++;
            if (shared_out > SHARED_CREDITS) fail("more shared records than shared credits");
          end
          if (accept_rec.last) begin
            t.marker_seen = 1;
            finished++;
            // A thread that ended on an error may have fetched the window after its last
            if (t.fetches > (t.final_offset - 1) / WINDOW_BYTES + 1) unused_windows++;
            if (!window_count_ok(t)) begin
              fail($sformatf(
                   "thread %0d fetched %0d windows for %0d steps", t.id, t.fetches, t.final_offset
                   ));
            end
            if (t.final_offset > PAGE_BYTES) page_cross_threads++;
            foreach (t.pages[i]) free_pages.push_back(t.pages[i]);
            note_free(t);
          end
          ri.rel.tid = accept_rec.tid;
          ri.rel.reserve = accept_rec.reserve;
          ri.rel.last = accept_rec.last;
          ri.due = cycle + $urandom_range(release_delay);
          if (partner_parked(ri.rel)) parked_waits++;
          releases.push_back(ri);
        end
      end

      // Release one due entry a cycle, not always the oldest
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < releases.size() && i < 4; i++) begin
          if (releases[i].due <= cycle && !partner_parked(releases[i].rel)
              && (pick < 0 || $urandom_range(1) == 0)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          thread_c t;
          release_rec   <= releases[pick].rel;
          release_valid <= 1'b1;
          t = by_entry[releases[pick].rel.tid.lane][releases[pick].rel.tid.entry];
          if (releases[pick].rel.reserve) begin
            t.reserve_out = 0;
            note_free(t);
          end else begin
            shared_out--;
          end
          releases.delete(pick);
        end
      end
      accept_ready <= $urandom_range(99) < accept_ready_pct;
    end
  end

  // Release a hot-line batch's held fill once every thread of the batch has parked on it, or
  // once one of them has stepped past its first step because the line was in the L1
  always @(posedge clk) begin
    if (!rst_n) begin
      l2_hold = 0;
    end else if (l2_hold && batch_threads.size() == NUM_LANES) begin
      bit all_parked;
      bit passed;
      all_parked = 1;
      passed = 0;
      foreach (batch_threads[i]) begin
        if (!dut.parked[batch_threads[i].lane][batch_threads[i].entry]) all_parked = 0;
        if (batch_threads[i].last_issue > 0 || batch_threads[i].marker_seen) passed = 1;
      end
      if (all_parked) hot_held_fills++;
      if (all_parked || passed) l2_hold = 0;
    end
  end

  // Credit returns
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (credit_return[l]) begin
          if (freeable[l] == 0) fail($sformatf("lane %0d returned a credit for a busy thread", l));
          else freeable[l]--;
          credits[l]++;
          if (credits[l] > LANE_THREADS) fail($sformatf("lane %0d returned too many credits", l));
        end
      end
    end
  end

  // Nothing valid or ready in reset, from the first reset edge on
  logic rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && cycle > 1) begin
      if (create_ready || accept_valid || l2_req_valid || l2_resp_ready
          || win_req_valid[0] || win_req_valid[WIN_PORTS-1] || dut.wake_ready != '0) begin
        fail("cluster output valid or input ready in reset");
      end
    end
  end

  // Cycle counter and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d threads finished", cycle, finished,
               thread_total);
      $finish;
    end
    if (cycle % 20000 == 0 && cycle > 0) begin
      $display("tb_cluster: cycle %0d, created %0d, finished %0d, records %0d", cycle, created,
               finished, accepts_seen);
    end
  end

  // Check that everything came back
  task automatic final_checks();
    for (int l = 0; l < NUM_LANES; l++) begin
      if (credits[l] != LANE_THREADS) fail($sformatf("lane %0d holds %0d credits", l, credits[l]));
      if (freeable[l] != 0) fail($sformatf("lane %0d kept %0d ended threads", l, freeable[l]));
    end
    foreach (by_flow[i]) begin
      if (by_flow[i].exp.size() != 0) fail($sformatf("thread %0d missing records", i));
    end
    if (shared_out != 0) fail("shared credits outstanding at the end");
  endtask

  localparam int PIPE_PROBE = 2 + XPIPE_LATENCY;

  // Slot loop period between two issues of a slot with no switch-out between
  longint slot_last_s0[NUM_WARP_SLOTS];
  longint period_sum;
  longint period_count;
  longint period_min;
  longint period_hist[10];
  longint issue_cycles;
  longint again_picks;
  longint again_cancels;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_last_s0[s]) slot_last_s0[s] = -1;
    end else begin
      if (dut.u_sched.pipe_valid_r[0]) begin
        automatic int s = int'(dut.u_sched.pipe_slot_r[0]);
        if (slot_last_s0[s] >= 0 && cycle >= measure_from && cycle < measure_to) begin
          automatic longint p = cycle - slot_last_s0[s];
          period_sum += p;
          period_count++;
          if (period_min == 0 || p < period_min) period_min = p;
          period_hist[(p>9)?9 : p]++;
        end
        slot_last_s0[s] = cycle;
      end
      if (cycle >= measure_from && cycle < measure_to && dut.issue_valid != '0) issue_cycles++;
      if (dut.u_sched.pick_go && dut.u_sched.pipe_valid_r[PIPE_PROBE-1]
          && dut.u_sched.pick_slot == dut.u_sched.s5_slot) begin
        again_picks++;
        if (dut.u_sched.switch_out) again_cancels++;
      end
      if (dut.u_sched.switch_out) slot_last_s0[int'(dut.u_sched.s5_slot)] = -1;
    end
  end

  // Warp slot rules: a model of every slot's lanes, joins and issue count,
  // kept from formations, picks, write-backs, folds and steering, against
  // which the scheduler's picks, pops, switch-outs and folds are checked
  localparam int ISSUE_CAP = 16;
  localparam int SLOT_WAIT_MARGIN = 3 * NUM_WARP_SLOTS;

  typedef enum int {
    MODEL_EMPTY,
    MODEL_READY,
    MODEL_FLIGHT
  } model_state_e;

  model_state_e                 model_state        [NUM_WARP_SLOTS];
  logic         [NUM_LANES-1:0] model_mask         [NUM_WARP_SLOTS];
  logic         [NUM_LANES-1:0] model_fold         [NUM_WARP_SLOTS];
  logic         [NUM_LANES-1:0] model_join         [NUM_WARP_SLOTS];
  int                           model_entry        [NUM_WARP_SLOTS] [   NUM_LANES];
  int                           model_issues       [NUM_WARP_SLOTS];
  bit                           model_got_fold     [NUM_WARP_SLOTS];
  int                           model_wait         [NUM_WARP_SLOTS];
  bit                           source_valid;
  int                           source_slot;
  logic         [NUM_LANES-1:0] source_stay;
  longint                       steer_events;
  longint                       steer_in_flight;
  longint                       steer_past_thinner;
  longint                       steer_again;
  longint                       thin_drained;
  int                           model_lanes_at_pick[NUM_WARP_SLOTS];
  longint                       fold_events;
  longint                       fold_lanes_sum;
  longint                       fold_in_flight;
  longint                       fullest_mattered;
  longint                       capped_outs;
  longint                       capped_fold_outs;
  int                           max_slot_wait;
  longint                       occupied_sum;
  longint                       thread_step_last   [     NUM_LANES] [LANE_THREADS];
  longint                       thread_gap_sum;
  longint                       thread_gap_count;

  function automatic int lanes_of(input logic [NUM_LANES-1:0] mask);
    return $countones(mask);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_state[s]) begin
        model_state[s] = MODEL_EMPTY;
        model_mask[s] = '0;
        model_fold[s] = '0;
        model_join[s] = '0;
        model_issues[s] = 0;
        model_got_fold[s] = 0;
        model_wait[s] = 0;
        model_lanes_at_pick[s] = 0;
      end
      source_valid = 0;
      foreach (thread_step_last[l, e]) thread_step_last[l][e] = -1;
    end else begin
      automatic bit pick = dut.u_sched.pick_go;
      automatic int ps = int'(dut.u_sched.pick_slot);
      automatic bit again = dut.u_sched.pick_again;
      automatic bit s5 = dut.u_sched.s5_valid;
      automatic int s5s = int'(dut.u_sched.s5_slot);
      automatic bit sw = dut.u_sched.switch_out;
      automatic logic [NUM_LANES-1:0] fold = dut.fold;
      automatic int target = int'(dut.u_sched.target_slot_r);
      automatic logic [NUM_LANES-1:0] pend_at_pick = '0;
      automatic logic [NUM_LANES-1:0] steer_lanes = '0;
      automatic int steer_slot[NUM_LANES];
      automatic int steer_thinnest[NUM_LANES];
      automatic int occupied = 0;

      // Check the pops: a formation takes every ready head, and otherwise
      // each ready head joins the fullest open slot with its lane free, the
      // one with fewer issues first on a tie. A slot is open while it is in
      // use, has two issues left, is not in write-back and is not the fold
      // target of the cycle.
      if (dut.u_sched.form_go) begin
        if (dut.pop != dut.ready_valid) begin
          fail($sformatf("formation popped lanes %h of ready lanes %h", dut.pop, dut.ready_valid));
        end
      end else begin
        for (int l = 0; l < NUM_LANES; l++) begin
          steer_slot[l] = -1;
          steer_thinnest[l] = NUM_LANES + 1;
          if (!dut.ready_valid[l]) continue;
          for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
            automatic int lanes = lanes_of(model_mask[s] | model_fold[s] | model_join[s]);
            if (model_state[s] == MODEL_EMPTY || model_issues[s] > ISSUE_CAP - 2) continue;
            if (s5 && s5s == s) continue;
            if (source_valid && dut.u_sched.target_valid_r && target == s) continue;
            if (model_mask[s][l] || model_fold[s][l] || model_join[s][l]) continue;
            if (lanes < steer_thinnest[l]) steer_thinnest[l] = lanes;
            if (steer_slot[l] >= 0) begin
              automatic int best = steer_slot[l];
              automatic
              int
              best_lanes = lanes_of(
                  model_mask[best] | model_fold[best] | model_join[best]
              );
              if (lanes < best_lanes) continue;
              if (lanes == best_lanes && model_issues[s] >= model_issues[best]) continue;
            end
            steer_slot[l] = s;
          end
          if (steer_slot[l] >= 0) steer_lanes[l] = 1'b1;
        end
        if (dut.pop != steer_lanes) begin
          fail($sformatf(
               "popped lanes %h without a formation, steering expects %h", dut.pop, steer_lanes));
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (steer_lanes[l]) begin
            automatic int ss = steer_slot[l];
            steer_events++;
            if (model_state[ss] == MODEL_FLIGHT) steer_in_flight++;
            if (steer_thinnest[l] < lanes_of(model_mask[ss] | model_fold[ss] | model_join[ss]))
              steer_past_thinner++;
          end
        end
      end

      // Check a fold against the slot that switched out one cycle before
      if (fold != '0) begin
        automatic
        logic [NUM_LANES-1:0]
        room = ~(model_mask[target] | model_fold[target] | model_join[target]);
        fold_events++;
        fold_lanes_sum += lanes_of(fold);
        if (!source_valid) fail("threads folded without a switch-out");
        else if ((fold & ~source_stay) != '0) fail("fold moved a thread that did not stay");
        else if (fold != (source_stay & room)) begin
          fail($sformatf(
               "fold into slot %0d moved lanes %h, free stayed lanes are %h",
               target,
               fold,
               source_stay & room
               ));
        end
        if (model_state[target] == MODEL_EMPTY) fail($sformatf("fold into empty slot %0d", target));
        if (s5 && s5s == target) fail($sformatf("fold into slot %0d in its write-back", target));
        if (model_issues[target] >= ISSUE_CAP) fail($sformatf("fold into capped slot %0d", target));
        if (lanes_of(
                model_mask[target] | model_fold[target] | model_join[target]
            ) < lanes_of(
                source_stay
            )) begin
          fail($sformatf(
               "fold into slot %0d of %0d lanes from a slot of %0d",
               target,
               lanes_of(
                   model_mask[target] | model_fold[target] | model_join[target]
               ),
               lanes_of(
                   source_stay
               )
               ));
        end
        if (model_state[target] == MODEL_FLIGHT) fold_in_flight++;
      end

      // Check a pick: its lanes, its entries, the slot's state and the fullest-first rule
      if (pick) begin
        automatic logic [NUM_LANES-1:0] again_lanes;
        automatic logic [NUM_LANES-1:0] fresh_lanes;
        again_lanes  = dut.pick_valid & dut.pick_again;
        fresh_lanes  = dut.pick_valid & ~dut.pick_again;
        pend_at_pick = model_fold[ps] | model_join[ps];
        if (again && model_join[ps] != '0) steer_again++;
        if (again) begin
          if (!(s5 && s5s == ps && model_state[ps] == MODEL_FLIGHT)) begin
            fail($sformatf("slot %0d picked again outside its write-back", ps));
          end
          if (again_lanes != model_mask[ps] || fresh_lanes != pend_at_pick) begin
            fail($sformatf(
                 "slot %0d picked again with lanes %h and %h, model %h and %h",
                 ps,
                 again_lanes,
                 fresh_lanes,
                 model_mask[ps],
                 pend_at_pick
                 ));
          end
        end else begin
          if (model_state[ps] != MODEL_READY)
            fail($sformatf("slot %0d picked while not ready", ps));
          if (again_lanes != '0 || fresh_lanes != (model_mask[ps] | pend_at_pick)) begin
            fail($sformatf(
                 "slot %0d picked with lanes %h, model %h",
                 ps,
                 dut.pick_valid,
                 model_mask[ps] | pend_at_pick
                 ));
          end
          if (!dut.u_sched.oldest_pick) begin
            for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
              if (model_state[s] == MODEL_READY && s != ps) begin
                automatic int other = lanes_of(model_mask[s] | model_fold[s] | model_join[s]);
                automatic int mine = lanes_of(model_mask[ps] | model_fold[ps] | model_join[ps]);
                if (other > mine) begin
                  fail($sformatf(
                       "slot %0d of %0d lanes picked before slot %0d of %0d", ps, mine, s, other));
                end
              end
            end
          end
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (dut.pick_valid[l] && int'(dut.pick_entry[l]) != model_entry[ps][l]) begin
            fail($sformatf(
                 "slot %0d lane %0d picked entry %0d, model %0d",
                 ps,
                 l,
                 dut.pick_entry[l],
                 model_entry[ps][l]
                 ));
          end
        end
        begin
          automatic int ready_lanes_min = NUM_LANES + 1;
          for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
            if (model_state[s] == MODEL_READY && s != ps && lanes_of(
                    model_mask[s] | model_fold[s] | model_join[s]
                ) < lanes_of(
                    model_mask[ps] | model_fold[ps] | model_join[ps]
                )) begin
              ready_lanes_min = 0;
            end
          end
          if (!again && !dut.u_sched.oldest_pick && ready_lanes_min == 0) fullest_mattered++;
        end
      end

      // Check the cap at a write-back
      if (s5) begin
        automatic int stayed = lanes_of(dut.stay);
        automatic bit others_wait = 0;
        foreach (model_state[s]) if (model_state[s] == MODEL_READY) others_wait = 1;
        if (model_issues[s5s] >= ISSUE_CAP && !sw) begin
          fail($sformatf("slot %0d kept after %0d issues", s5s, model_issues[s5s]));
        end
        if (sw && model_fold[s5s] != '0)
          fail($sformatf("slot %0d switched out with folded threads", s5s));
        if (sw && model_join[s5s] != '0)
          fail($sformatf("slot %0d switched out with joined threads", s5s));
        // Count a slot that had at most a third of the lanes at its last pick and emptied
        if (sw && stayed == 0 && model_lanes_at_pick[s5s] > 0
            && model_lanes_at_pick[s5s] <= NUM_LANES / 3)
          thin_drained++;
        // Count a capped switch-out of a slot that would otherwise have issued again
        if (sw && model_issues[s5s] >= ISSUE_CAP && stayed > 0
            && (stayed >= threshold || !others_wait)) begin
          capped_outs++;
          if (model_got_fold[s5s]) capped_fold_outs++;
        end
      end

      // Check the wait of every ready slot
      for (int s = 0; s < NUM_WARP_SLOTS; s++) begin
        if (model_state[s] == MODEL_READY && !(pick && ps == s)) begin
          model_wait[s]++;
          if (model_wait[s] > max_slot_wait) max_slot_wait = model_wait[s];
          if (model_wait[s] == oldest + SLOT_WAIT_MARGIN + 1) begin
            fail($sformatf("slot %0d ready for more than %0d cycles", s, oldest + SLOT_WAIT_MARGIN
                 ));
          end
        end else begin
          model_wait[s] = 0;
        end
        if (model_state[s] != MODEL_EMPTY) occupied++;
      end
      if (cycle >= measure_from && cycle < measure_to) occupied_sum += occupied;

      // Update the model: fold entries, formation, pick, write-back, then the fold itself
      for (int l = 0; l < NUM_LANES; l++) begin
        if (fold[l]) model_entry[target][l] = model_entry[source_slot][l];
      end
      if (dut.u_sched.form_go) begin
        automatic int fs = int'(dut.u_sched.form_slot);
        if (model_state[fs] != MODEL_EMPTY) fail($sformatf("warp formed in slot %0d in use", fs));
        model_state[fs] = MODEL_READY;
        model_mask[fs] = dut.pop;
        model_fold[fs] = '0;
        model_join[fs] = '0;
        model_issues[fs] = 0;
        model_got_fold[fs] = 0;
        for (int l = 0; l < NUM_LANES; l++) model_entry[fs][l] = int'(dut.ready_entry[l]);
      end
      if (pick) begin
        model_state[ps] = MODEL_FLIGHT;
        model_mask[ps] |= model_fold[ps] | model_join[ps];
        model_fold[ps] = '0;
        model_join[ps] = '0;
        model_lanes_at_pick[ps] = lanes_of(model_mask[ps]);
        if (!(again && sw)) model_issues[ps]++;
        if (model_issues[ps] > ISSUE_CAP)
          fail($sformatf("slot %0d issued %0d times", ps, model_issues[ps]));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (steer_lanes[l]) begin
          model_join[steer_slot[l]][l]  = 1'b1;
          model_entry[steer_slot[l]][l] = int'(dut.ready_entry[l]);
        end
      end
      source_valid = 0;
      if (s5) begin
        if (sw) begin
          model_state[s5s] = MODEL_EMPTY;
          model_mask[s5s] = '0;
          source_valid = 1;
          source_slot = s5s;
          source_stay = dut.stay;
        end else begin
          model_state[s5s] = (pick && again) ? MODEL_FLIGHT : MODEL_READY;
          model_mask[s5s]  = dut.stay | ((pick && again) ? pend_at_pick : '0);
        end
      end
      if (fold != '0) begin
        model_fold[target] |= fold;
        model_got_fold[target] = 1;
      end

      // Time the steps of each thread
      for (int l = 0; l < NUM_LANES; l++) begin
        if (dut.create_fire[l]) thread_step_last[l][int'(dut.free_entry[l])] = -1;
        if (dut.issue_valid[l]) begin
          automatic int e = int'(dut.u_xpipe.s1_issue[l].entry);
          if (thread_step_last[l][e] >= 0 && cycle >= measure_from && cycle < measure_to) begin
            thread_gap_sum += cycle - thread_step_last[l][e];
            thread_gap_count++;
          end
          thread_step_last[l][e] = cycle;
        end
      end
    end
  end

  // Hot-row checks: the address stage flags exactly the steps on a hot state of their group
  bit     pred_valid            [NUM_LANES];
  bit     pred_hot              [NUM_LANES];
  bit     pred_cerr             [NUM_LANES];
  bit     pred_injected         [NUM_LANES];
  longint hot_issued;
  longint hot_served_sum;
  longint hot_served_all;
  longint hot_full_warps;
  longint mixed_warps;
  longint class_err_hot;
  longint class_err_cold;
  longint reset_release_cycle;
  longint hot_after_reset;
  longint first_hot_after_reset;
  int     hot_at_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pred_valid[l]) pred_valid[l] = 0;
    end else begin
      bit hot_seen [NUM_VSLOTS*NUM_GROUPS];
      bit cold_seen[NUM_VSLOTS*NUM_GROUPS];
      int served;
      for (int l = 0; l < NUM_LANES; l++) begin
        // A step on an injected word may leave the hot path: its row is marked
        // or its class is held, and a class that fails again is a table error
        if (pred_valid[l] && pred_injected[l] && !dut.u_xpipe.s2_hot[l]) continue;
        if (pred_valid[l] != dut.u_xpipe.s2_valid[l] || (pred_valid[l]
            && (pred_hot[l] != dut.u_xpipe.s2_hot[l] || pred_cerr[l] != dut.u_xpipe.s2_class_err[l]))) begin
          fail($sformatf(
               "lane %0d address stage hot %0d class error %0d, expected valid %0d hot %0d class error %0d",
               l,
               dut.u_xpipe.s2_hot[l],
               dut.u_xpipe.s2_class_err[l],
               pred_valid[l],
               pred_hot[l],
               pred_cerr[l]
               ));
        end
      end
      foreach (hot_seen[i]) begin
        hot_seen[i]  = 0;
        cold_seen[i] = 0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        pred_valid[l] = dut.issue_valid[l];
        pred_hot[l]   = 0;
        pred_cerr[l]  = 0;
        if (dut.issue_valid[l]) begin
          issue_t is;
          int sl;
          int g;
          is = dut.u_xpipe.s1_issue[l];
          sl = int'(is.svec.slot);
          g = int'(is.svec.group);
          pred_cerr[l] = (int'(is.cls) >> row_shift[sl][g]) != 0;
          pred_hot[l] = !pred_cerr[l] && is_hot_state(sl, g, is.svec.state);
          pred_injected[l] = step_injected(l, is);
          if (pred_cerr[l]) begin
            if (is_hot_state(sl, g, is.svec.state)) class_err_hot++;
            else class_err_cold++;
          end
          if (pred_hot[l]) begin
            hot_issued++;
            hot_seen[sl*NUM_GROUPS+g] = 1;
            if (cycle - reset_release_cycle < 16 && reset_release_cycle > 0) begin
              hot_after_reset++;
              if (first_hot_after_reset < 0) first_hot_after_reset = cycle - reset_release_cycle;
            end
          end else if (!pred_cerr[l]) begin
            cold_seen[sl*NUM_GROUPS+g] = 1;
          end
        end
      end
      foreach (hot_seen[i]) if (hot_seen[i] && cold_seen[i]) mixed_warps++;
      served =
          $countones(dut.u_xpipe.s4_valid_r & dut.u_xpipe.s4_hot_r & dut.u_xpipe.s4_hot_served_r);
      hot_served_all += served;
      if (cycle >= measure_from && cycle < measure_to) hot_served_sum += served;
      if (served == NUM_LANES) hot_full_warps++;
    end
  end

  real useful;
  int  min_useful;

  task automatic expect_cover(input string name, input longint count);
    if ($test$plusargs({"expect_", name})) begin
      if (count == 0) fail($sformatf("expected %s never happened", name));
    end
    $display("tb_cluster: %s %0d", name, count);
  endtask

  task automatic run_phase();
    creating = 1;
    wait (created >= thread_total);
    wait (finished >= thread_total && releases.size() == 0);
    repeat (50) @(posedge clk);
    creating = 0;
  endtask

  initial begin
    bit ok;
    cycle = 0;
    rst_n = 1'b0;
    create_valid = 1'b0;
    commit_start = 1'b0;
    commit_slot = 1'b0;
    creating = 0;
    hot_first = 0;
    batch_left = 0;
    repeat_left = 0;
    reset_release_cycle = 0;
    first_hot_after_reset = -1;
    clear_state();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    plan_table_injections();
    repeat (2) @(posedge clk);
    // Load both slots, the first one after a failed load when asked
    if ($test$plusargs("hot_load_err")) begin
      addr_t row;
      row = table_base(0, 0) | (addr_t'(start_state[0][0]) << (row_shift[0][0] + 2));
      cs_err_line = row[ADDR_W-1:LINE_OFFSET_W];
      cs_err_armed = 1;
      commit(0, ok);
      if (ok || cs_errors_sent == 0)
        fail($sformatf("hot-row load with %0d read errors was not refused", cs_errors_sent));
      cs_err_armed = 0;
    end
    commit(0, ok);
    if (!ok) fail("commit of slot 0 failed");
    if (!case_mode || both_slots) begin
      commit(1, ok);
      if (!ok) fail("commit of slot 1 failed");
    end

    if (reset_at > 0) begin
      // Reset in mid-traffic while hot-row steps are in flight, then run a full load
      // from a clean state with a hot-row step as early as the cluster takes one
      creating = 1;
      wait (cycle >= reset_at);
      while ((dut.u_xpipe.s3_hot_r | dut.u_xpipe.s4_hot_r) == '0 && cycle < reset_at + 20000)
      @(posedge clk);
      hot_at_reset = $countones(dut.u_xpipe.s3_hot_r | dut.u_xpipe.s4_hot_r);
      creating = 0;
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      clear_state();
      created   = 0;
      finished  = 0;
      hot_first = 1;
      rst_n <= 1'b1;
      reset_release_cycle = cycle + 1;
      $display("tb_cluster: reset with %0d hot-row steps in flight done at cycle %0d",
               hot_at_reset, cycle);
    end

    run_phase();
    final_checks();

    $display("tb_cluster: %0d threads, %0d records, %0d cycles", finished, accepts_seen, cycle);
    useful = real'(useful_sum) / real'(active_cycles * NUM_LANES);
    $display("tb_cluster: %0d cycles measured, %0.3f of issue slots used, %0.3f useful",
             active_cycles, real'(issue_lanes_sum) / real'(active_cycles * NUM_LANES), useful);
    if ($value$plusargs("min_useful=%d", min_useful) && useful * 1000.0 < real'(min_useful)) begin
      fail($sformatf(
           "useful steps %0.3f of issue slots, below %0.3f", useful, real'(min_useful) / 1000.0));
    end
    $display("tb_cluster: per issued lane step %0.3f lost, %0.3f missed",
             real'(loser_sum) / real'(issue_lanes_sum), real'(miss_sum) / real'(issue_lanes_sum));
    if (period_count > 0) begin
      $display(
          "tb_cluster: slot period min %0d mean %0.3f over %0d loops (6:%0d 7:%0d 8:%0d 9+:%0d)",
          period_min, real'(period_sum) / real'(period_count), period_count, period_hist[6],
          period_hist[7], period_hist[8], period_hist[9]);
      $display(
          "tb_cluster: issue in %0.3f of measured cycles, %0d picks in write-back, %0d cancelled",
          real'(issue_cycles) / real'(active_cycles), again_picks, again_cancels);
    end
    $display("tb_cluster: max ready wait %0d cycles", max_ready_wait);
    if (active_cycles > 0) begin
      $display(
          "tb_cluster: %0.2f lanes per issue, %0.2f slots occupied, %0.2f cycles between steps of a thread",
          issue_cycles > 0 ? real'(issue_lanes_sum) / real'(issue_cycles) : 0.0,
          real'(occupied_sum) / real'(active_cycles),
          thread_gap_count > 0 ? real'(thread_gap_sum) / real'(thread_gap_count) : 0.0);
    end
    $display(
        "tb_cluster: %0d folds of %0.2f lanes, %0d into a slot in flight, longest slot wait %0d cycles",
        fold_events, fold_events > 0 ? real'(fold_lanes_sum) / real'(fold_events) : 0.0,
        fold_in_flight, max_slot_wait);
    $display(
        "tb_cluster: %0d threads steered, %0d into a slot in flight, %0d past a thinner open slot",
        steer_events, steer_in_flight, steer_past_thinner);
    $display("tb_cluster: %0d picks again took joined threads, %0d thin slots emptied",
             steer_again, thin_drained);
    if ($test$plusargs("expect_starved") && max_slot_wait <= oldest) begin
      fail($sformatf("no ready slot waited past the bound of %0d cycles", oldest));
    end
    $display("tb_cluster: hot-row steps %0d issued, %0d served, %0.3f of useful steps measured",
             hot_issued, hot_served_all,
             useful_sum > 0 ? real'(hot_served_sum) / real'(useful_sum) : 0.0);
    if (scenario == "hotline") begin
      $display(
          "tb_cluster: %0d hot-line batches started one step before the start state, %0d fills held until all %0d threads of the batch parked",
          hot_cold_starts, hot_held_fills, NUM_LANES);
    end
    if (reset_release_cycle > 0) begin
      $display("tb_cluster: first hot-row step %0d cycles after reset", first_hot_after_reset);
    end
    expect_cover("hot", hot_served_all);
    expect_cover("hot_full_warp", hot_full_warps);
    expect_cover("mixed_warp", mixed_warps);
    expect_cover("class_err_hot", class_err_hot);
    expect_cover("class_err_cold", class_err_cold);
    expect_cover("hot_at_reset", hot_at_reset);
    expect_cover("hot_after_reset", hot_after_reset);
    expect_cover("oldest", oldest_picks);
    expect_cover("switch", switch_outs);
    expect_cover("mshr_full", mshr_full_cycles);
    expect_cover("fill_err", fill_err_markers);
    expect_cover("table_err", terr_markers);

    // Check the error counts against the end markers, one for each thread that ended on an error
    $display("tb_cluster: %0d table errors and %0d read errors counted, %0d and %0d end markers",
             table_err_sum, read_err_sum, terr_markers, fill_err_markers);
    if (reset_at == 0 && (table_err_sum != terr_markers || read_err_sum != fill_err_markers)) begin
      fail($sformatf("error counts %0d and %0d differ from the end markers %0d and %0d",
                     table_err_sum, read_err_sum, terr_markers, fill_err_markers));
    end
    $display("tb_cluster: table errors %0d at S5 and %0d at wakes, %0d lane cycles with both, %0d wakes not taken",
             s5_table_errs, wake_table_errs, two_table_errs, wakes_back);
    expect_cover("two_table_errs", two_table_errs);
    expect_cover("wake_back", wakes_back);
    $display("tb_cluster: %0d records waited for parked threads before their release",
             parked_waits);
    expect_cover("parked_waits", parked_waits);
    expect_cover("page_cross", page_cross_threads);
    $display("tb_cluster: window ends: %0d stepped on in the slot, %0d found a late window, %0d waited; %0d prefetches",
             cross_in_slot_sum, late_window_sum, window_wait_sum, prefetch_sum);
    expect_cover("cross_in_slot", cross_in_slot_sum);
    expect_cover("late_window", late_window_sum);
    expect_cover("window_wait", window_wait_sum);
    expect_cover("prefetch", prefetch_sum);
    expect_cover("unused_window", unused_windows);
    expect_cover("same_warp", full_same_warps);
    expect_cover("all_parked", full_parked_warps);
    expect_cover("fetch", fetch_sum);
    expect_cover("fold", fold_events);
    expect_cover("steer", steer_events);
    expect_cover("steer_in_flight", steer_in_flight);
    expect_cover("steer_fullest", steer_past_thinner);
    expect_cover("steer_again", steer_again);
    expect_cover("thin_drained", thin_drained);
    expect_cover("fold_in_flight", fold_in_flight);
    expect_cover("fullest", fullest_mattered);
    expect_cover("capped", capped_outs);
    expect_cover("capped_fold", capped_fold_outs);
    if (busy_mode) begin
      $display(
          "tb_cluster: while bank %0d was held, %0d MSHRs waited on it at most, %0d misses to other banks were answered, the slowest in %0d cycles (bound %0d)",
          busy_bank, busy_held_max, busy_other_answered, busy_other_max_wait, busy_bound);
      if (busy_held_max <= L2_IN_DEPTH) fail("the held bank never had more misses than credits");
      if (busy_other_answered == 0) fail("no miss to another bank was answered while one was held");
      if (cycle < busy_to) fail("the test ended before the held bank was released");
    end
    $display("tb_cluster: %0d misses held for an MSHR, %0d released, longest hold %0d cycles",
             held_events, held_releases, held_longest);
    expect_cover("held", held_events);
    if ($test$plusargs("expect_held") && held_releases != held_events) begin
      fail($sformatf("%0d held threads were never released", held_events - held_releases));
    end
    final_par_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // L1 data parity: one injection at a time, on the first word a group of
  // batches reads, in a set that no earlier thread has read, so that the line
  // fills way 0. Every error must name an injected word and count once.

  function automatic int l1_set_key(input line_addr_t ln);
    return int'(line_hash(ln)) * L1_SETS + int'(ln[2:0]);
  endfunction

  function automatic void arm_l1_injection();
    par_groups++;
    par_arm_wanted = !par_pending;
    if (par_pending) par_group_first = null;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      par_inject   <= '0;
      reload_ready <= 1'b1;
    end else begin
      // Arm the planned hot-row and class words one at a time
      if (!par_pending && !par_inject.armed && par_plan.size() > 0) begin
        par_word_t w;
        w = par_plan.pop_front();
        par_inject.armed <= 1'b1;
        par_inject.word <= w;
        par_pending = 1;
        par_arms++;
        $display("tb_cluster: %0d: armed %s word %0h lane %0d", cycle, w.kind.name(), w.index,
                 w.lane);
      end

      // Arm on the group's first word once its thread is built
      if (par_arm_wanted && par_group_first != null) begin
        thread_c t;
        addr_t a;
        line_addr_t ln;
        int key;
        int index;
        t = par_group_first;
        par_arm_wanted = 0;
        a = t.rec.table_base | (addr_t'(t.state_at[0]) << (t.rec.row_shift + 2))
            | (addr_t'(t.class_at[0]) << 2);
        ln = a[ADDR_W-1:LINE_OFFSET_W];
        key = l1_set_key(ln);
        if (!par_first_set_fresh || t.exp[0].err || t.exp[0].fill_err
            || is_hot_state(int'(t.rec.svec.slot), int'(t.rec.svec.group), t.state_at[0])) begin
          $display("tb_cluster: %0d: group of thread %0d not armed, set %0d already used", cycle, t.id,
                   key);
        end else begin
          index = (int'(line_hash(ln)) << 8) | (int'(ln[2:0]) << 5) | (0 << 4)
              | int'(a[LINE_OFFSET_W-1:2]);
          par_index_group[index] = par_arms;
          par_inject.armed <= 1'b1;
          par_inject.word.kind <= PAR_L1_DATA;
          par_inject.word.unit <= '0;
          par_inject.word.lane <= '0;
          par_inject.word.index <= PAR_INDEX_W'(index);
          par_pending = 1;
          par_arms++;
          $display("tb_cluster: %0d: armed L1 word %0h for thread %0d", cycle, index, t.id);
        end
        par_group_first = null;
      end

      // Arm on every allocation of the round's line, for the word the round reads
      if (round_arm && !par_pending && !par_inject.armed && dut.u_xpipe.u_mshr.i_alloc_valid
          && line_key(dut.u_xpipe.u_mshr.i_alloc_slot, dut.u_xpipe.u_mshr.i_alloc_line)
             == round_key) begin
        int index;
        index = (int'(dut.u_xpipe.u_mshr.i_alloc_bank) << 8)
            | (int'(dut.u_xpipe.u_mshr.i_alloc_line[2:0]) << 5)
            | (int'(dut.u_xpipe.u_mshr.i_alloc_way) << 4) | round_word;
        par_index_group[index] = par_arms;
        par_inject.armed <= 1'b1;
        par_inject.word.kind <= PAR_L1_DATA;
        par_inject.word.unit <= '0;
        par_inject.word.lane <= '0;
        par_inject.word.index <= PAR_INDEX_W'(index);
        par_pending = 1;
        par_arms++;
      end
      if (par_injected) begin
        par_pulses++;
        if (!par_inject.armed) fail("injection pulse while not armed");
        par_inject.armed <= 1'b0;
        par_pending = 0;
      end

      // Check the reports against the injected words
      if (par_l1_report.first_valid || par_l1_report.corrected != 0
          || par_l1_report.uncorrected != 0) begin
        int index;
        par_reports++;
        index = int'(par_l1_report.first.index);
        if (!par_l1_report.first_valid || par_l1_report.first.kind != PAR_L1_DATA
            || par_l1_report.first.unit != 0) begin
          fail($sformatf("L1 parity report without a valid first error: %p", par_l1_report));
        end else if (!par_index_group.exists(index)) begin
          fail($sformatf("L1 parity error on word %0h, which was never injected", index));
        end else begin
          par_group_seen[par_index_group[index]] = 1'b1;
        end
        // The lane named first must not commit the step it read the word for
        if (dut.result_valid[par_l1_report.first.lane]
            && dut.result[par_l1_report.first.lane].outcome == STEP_HIT) begin
          fail($sformatf("lane %0d committed a step whose word failed its parity check",
                         par_l1_report.first.lane));
        end
        if (par_l1_report.corrected != 1 || par_l1_report.uncorrected != 0) begin
          fail($sformatf("L1 parity report counts %0d corrected, %0d uncorrected, expected 1 and 0",
                         par_l1_report.corrected, par_l1_report.uncorrected));
        end
      end
      check_table_report(par_hot_report, PAR_HOT_ROW);
      check_table_report(par_class_report, PAR_CLASS);
      if (reload_valid && reload_ready) take_reload(reload_rec);

      // Note broadcast reads and back-to-back reads of a failing word
      if ($countones(dut.u_xpipe.s4_l1_par_err) > 1) par_bcast++;
      if ((par_bank_err_r & dut.u_xpipe.s4_bank_par_err) != '0) par_repeat++;
      par_bank_err_r <= dut.u_xpipe.s4_bank_par_err;
    end

    // Check the L1 parity model and the taken steps
    // They run inside this process because the random numbers that each process draws
    // depend on how many processes the testbench has, so a new one changes every test's traffic.
    check_l1_parity();
    check_commits();
  end

  // L1 parity model
  // The lines of the MSHRs and the L1 ways follow the allocation and fill ports. A failed read
  // joins the MSHR of its line, else loses after a drop in the cycle before, else waits for an
  // MSHR when none is free, else loses to a lower bank's conversion, else converts.
  typedef enum int {
    FAIL_JOIN,
    FAIL_DROPPED,
    FAIL_CONVERT
  } fail_kind_e;

  function automatic int way_index(input int bank, input int set, input int way);
    return (bank << 4) | (set << 1) | way;
  endfunction

  function automatic string outcome_name(input step_outcome_e outcome, input bit held);
    if (outcome == STEP_LOST && held) return "lost and held";
    return outcome.name();
  endfunction

  task automatic check_l1_parity();
    if (!rst_n) begin
      foreach (mshr_pending[m]) mshr_pending[m] = 0;
      mshrs_pending = 0;
      way_line.delete();
      bad_word.delete();
      bad_injection.delete();
      drop_cycle.delete();
      exp_l1_report = '0;
    end else begin
      automatic bit mshr_free = dut.u_xpipe.mshr_free;
      automatic bit alloc = dut.u_xpipe.u_mshr.i_alloc_valid;
      automatic int alloc_id = int'(dut.u_xpipe.u_mshr.o_free_id);
      automatic longint alloc_key = line_key(dut.u_xpipe.u_mshr.i_alloc_slot,
                                             dut.u_xpipe.u_mshr.i_alloc_line);
      automatic int lowest_convert = L1_BANKS;
      automatic par_report_t expect_next = '0;
      bit         read     [NUM_LANES];
      longint     read_key [NUM_LANES];
      int         read_word[NUM_LANES];
      int         read_bank[NUM_LANES];
      int         read_set [NUM_LANES];
      bit         failed   [NUM_LANES];
      fail_kind_e kind     [NUM_LANES];
      int         join_id  [NUM_LANES];
      bit         bank_done[int];

      bank_done.delete();

      // Check the report of the cycle before
      if (par_l1_report != exp_l1_report) begin
        fail($sformatf("L1 parity report %p, the model expects %p", par_l1_report, exp_l1_report));
      end
      if (mshrs_pending == L1_MSHRS && mshr_free) begin
        fail("an MSHR is free while every MSHR holds a line that has not filled");
      end

      // Find the word each lane read from the L1
      for (int l = 0; l < NUM_LANES; l++) begin
        thread_c t;
        int k;
        addr_t a;
        line_addr_t ln;
        read[l] = 0;
        failed[l] = 0;
        if (!dut.u_xpipe.s4_valid_r[l] || dut.u_xpipe.s4_hot_r[l] || dut.u_xpipe.s4_class_err_r[l]
            || dut.u_xpipe.s4_cls_hold_r[l]) begin
          continue;
        end
        t = by_entry[l][int'(dut.u_xpipe.s4_entry_r[l])];
        if (t == null || t.last_issue < 0 || t.last_issue >= t.state_at.size()) continue;
        k = t.last_issue;
        a = t.rec.table_base | (addr_t'(t.state_at[k]) << (t.rec.row_shift + 2))
            | (addr_t'(t.class_at[k]) << 2);
        ln = a[ADDR_W-1:LINE_OFFSET_W];
        read[l] = 1;
        read_key[l] = line_key(t.rec.svec.slot, ln);
        read_word[l] = int'(a[LINE_OFFSET_W-1:2]);
        read_bank[l] = int'(line_hash(ln));
        read_set[l] = int'(ln[2:0]);
        if (dut.u_xpipe.s4_outcome[l] == STEP_HIT && bad_word.exists(read_key[l])
            && bad_word[read_key[l]] == read_word[l]) begin
          fail($sformatf("lane %0d took word %0d of line %0h, stored with wrong parity", l,
                         read_word[l], read_key[l]));
        end
      end

      // Classify the reads that failed their parity check
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!dut.u_xpipe.s4_l1_par_err[l]) continue;
        if (!read[l]) begin
          fail($sformatf("lane %0d failed a parity check on a step that reads no L1 word", l));
          continue;
        end
        if (!bad_word.exists(read_key[l]) || bad_word[read_key[l]] != read_word[l]) begin
          fail($sformatf("lane %0d failed a parity check on word %0d of line %0h, stored right", l,
                         read_word[l], read_key[l]));
          continue;
        end
        failed[l] = 1;
        kind[l] = FAIL_CONVERT;
        for (int m = 0; m < L1_MSHRS; m++) begin
          if (mshr_pending[m] && mshr_key[m] == read_key[l]) begin
            kind[l] = FAIL_JOIN;
            join_id[l] = m;
          end
        end
        if (kind[l] == FAIL_CONVERT && drop_cycle.exists(read_key[l])
            && drop_cycle[read_key[l]] == cycle - 1) begin
          kind[l] = FAIL_DROPPED;
        end
        if (kind[l] == FAIL_CONVERT && read_bank[l] < lowest_convert) lowest_convert = read_bank[l];
      end

      // Check each failed read's outcome and build the report it gives
      for (int l = 0; l < NUM_LANES; l++) begin
        step_outcome_e outcome;
        step_outcome_e want;
        bit held;
        bit want_held;
        int want_id;
        int way;
        string rule;
        if (!failed[l]) continue;
        outcome = dut.u_xpipe.s4_outcome[l];
        held = dut.u_xpipe.s4_held[l];
        want = STEP_LOST;
        want_held = 0;
        want_id = -1;
        case (kind[l])
          FAIL_JOIN: begin
            want = STEP_PARKED;
            want_id = join_id[l];
            rule = "join the conversion in flight";
          end
          FAIL_DROPPED: rule = "lose, its way dropped a cycle before";
          default: begin
            if (!mshr_free) begin
              want_held = 1;
              rule = "lose and wait, every MSHR busy";
            end else if (read_bank[l] != lowest_convert) begin
              rule = "lose to the conversion of a lower bank";
            end else begin
              want = STEP_PARKED;
              want_id = alloc_id;
              rule = "convert";
              if (!alloc || alloc_key != read_key[l]) begin
                fail($sformatf("lane %0d: the failed read of line %0h took no MSHR", l,
                               read_key[l]));
              end
            end
          end
        endcase
        if (outcome != want || held != want_held
            || (want == STEP_PARKED && int'(dut.u_xpipe.s4_park_id[l]) != want_id)) begin
          fail($sformatf(
               "lane %0d: failed read of line %0h is %s on MSHR %0d, it should %s (%s, MSHR %0d)",
               l, read_key[l], outcome_name(outcome, held), dut.u_xpipe.s4_park_id[l], rule,
               outcome_name(want, want_held), want_id));
        end

        // Count each bank read once
        if (bank_done.exists(read_bank[l])) continue;
        bank_done[read_bank[l]] = 1;
        par_fail_reads++;
        if (bad_injection.exists(read_key[l])) injection_read[bad_injection[read_key[l]]] = 1;
        if (!mshr_free) par_busy_reads++;
        case (kind[l])
          FAIL_JOIN: par_joins++;
          FAIL_DROPPED: par_drop_losses++;
          default: begin
            if (want_held) par_busy_held++;
            else if (want == STEP_PARKED) par_converts++;
            else par_lower_losses++;
          end
        endcase
        way = -1;
        for (int w = 0; w < L1_WAYS; w++) begin
          automatic int index = way_index(read_bank[l], read_set[l], w);
          if (way_line.exists(index) && way_line[index] == read_key[l]) way = w;
        end
        if (way < 0) fail($sformatf("line %0h failed a read while in no L1 way", read_key[l]));
        expect_next.corrected++;
        if (!expect_next.first_valid) begin
          expect_next.first_valid = 1'b1;
          expect_next.first.kind = PAR_L1_DATA;
          expect_next.first.lane = PAR_LANE_W'(l);
          expect_next.first.index = PAR_INDEX_W'((way_index(read_bank[l], read_set[l], way) << 4)
                                                 | read_word[l]);
        end
        // A lost read leaves its way invalid, and the RAM keeps the word
        if (want == STEP_LOST) drop_cycle[read_key[l]] = cycle;
      end
      exp_l1_report = expect_next;

      // Fill: the way holds its line, with the armed word stored wrong when the cluster pulses
      if (dut.u_xpipe.u_mshr.o_fill_valid) begin
        automatic int index = way_index(int'(dut.u_xpipe.u_mshr.o_fill_bank),
                                        int'(dut.u_xpipe.u_mshr.o_fill_set),
                                        int'(dut.u_xpipe.u_mshr.o_fill_way));
        automatic int m = -1;
        automatic bit armed_here = par_inject.armed && par_inject.word.kind == PAR_L1_DATA
            && int'(par_inject.word.index >> WORD_SEL_W) == index;
        for (int i = 0; i < L1_MSHRS; i++) if (mshr_pending[i] && mshr_way[i] == index) m = i;
        if (m < 0) begin
          fail($sformatf("fill of L1 way %0h, which no MSHR holds", index));
        end else begin
          automatic longint key = mshr_key[m];
          mshr_pending[m] = 0;
          mshrs_pending--;
          bad_word.delete(key);
          bad_injection.delete(key);
          if (dut.u_xpipe.o_l1_injected) begin
            if (!armed_here) fail($sformatf("wrong parity stored in L1 way %0h, never armed", index));
            bad_word[key] = int'(par_inject.word.index[WORD_SEL_W-1:0]);
            bad_injection[key] = par_pulses;
          end else if (armed_here && !dut.u_xpipe.u_mshr.o_fill_err) begin
            fail($sformatf("fill of L1 way %0h stored no error while armed for it", index));
          end
          if (dut.u_xpipe.u_mshr.o_fill_err) way_line.delete(index);
        end
      end else if (dut.u_xpipe.o_l1_injected) begin
        fail("wrong L1 parity stored without a fill");
      end

      // Allocation: the victim way now holds the new line
      if (alloc) begin
        automatic int index = way_index(int'(dut.u_xpipe.u_mshr.i_alloc_bank),
                                        int'(dut.u_xpipe.u_mshr.i_alloc_line[2:0]),
                                        int'(dut.u_xpipe.u_mshr.i_alloc_way));
        if (mshr_pending[alloc_id]) fail($sformatf("MSHR %0d allocated before its fill", alloc_id));
        if (way_line.exists(index) && way_line[index] != alloc_key) begin
          bad_word.delete(way_line[index]);
          bad_injection.delete(way_line[index]);
        end
        for (int w = 0; w < L1_WAYS; w++) begin
          automatic int other = (index & ~1) | w;
          if (other != index && way_line.exists(other) && way_line[other] == alloc_key) begin
            way_line.delete(other);
          end
        end
        way_line[index] = alloc_key;
        mshr_pending[alloc_id] = 1;
        mshr_key[alloc_id] = alloc_key;
        mshr_way[alloc_id] = index;
        mshrs_pending++;
      end
    end
  endtask

  // Commit monitor: each step is taken once, in byte order, with the model's next state
  task automatic check_commit(input int lane, input int entry, input svec_t wsvec);
    thread_c t;
    int k;
    t = by_entry[lane][entry];
    if (t == null) begin
      fail($sformatf("lane %0d took a step of unknown entry %0d", lane, entry));
      return;
    end
    k = t.committed;
    if (k >= t.next_at.size() || int'(wsvec.offset) != k + 1) begin
      fail($sformatf("thread %0d took the step to offset %0d, expected %0d", t.id, wsvec.offset,
                     k + 1));
    end else if (!wsvec.err && wsvec.state != state_t'(t.next_at[k])) begin
      fail($sformatf("thread %0d took the step at offset %0d to state %0h, expected %0h", t.id, k,
                     wsvec.state, t.next_at[k]));
    end
    t.committed = k + 1;
  endtask

  task automatic check_commits();
    if (!rst_n) return;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (dut.s5_we[l]) check_commit(l, int'(dut.result[l].entry), dut.s5_wsvec[l]);
      if (dut.wake_fire[l]) check_commit(l, int'(dut.wake[l].entry), dut.wake_wsvec[l]);
    end
  endtask


  // Hot-row and class words: planned before the commit of slot 0, so that the
  // commit writes them with wrong parity, and reloaded by the bench on request
  par_word_t       par_plan[$];
  int              par_table_seen[longint];
  int              par_table_reports;
  longint          par_hot_word;
  int              par_class_read;
  int              par_reloads;
  par_reload_t     reload_queue[$];
  longint          reload_due[$];

  function automatic longint table_key(input par_word_t w);
    return (longint'(w.kind) << 40) | (longint'(w.kind == PAR_CLASS ? w.lane : 0) << 32)
        | longint'(w.index);
  endfunction

  // The class words come first, because a COMMIT writes the class maps before
  // the hot rows. The hot word is the most frequent class below 16 (part 0 of
  // its row) of the start row of the group with the shortest rows.
  function automatic void plan_table_injections();
    if ($test$plusargs("par_class")) begin
      for (int i = 0; i < 16; i++) begin
        par_word_t w;
        w = '0;
        w.kind = PAR_CLASS;
        w.lane = PAR_LANE_W'((5 * i + 3) % NUM_LANES);
        w.index = PAR_INDEX_W'({1'b0, 4'(i % USED_GROUPS), 8'(8'h08 + 15 * i)});
        par_plan.push_back(w);
        par_table_seen[table_key(w)] = 0;
      end
    end
    if ($test$plusargs("par_hot")) begin
      par_word_t w;
      int g;
      int best;
      int best_count;
      g = 0;
      for (int k = 1; k < USED_GROUPS; k++) if (row_shift[0][k] < row_shift[0][g]) g = k;
      best = 0;
      best_count = -1;
      for (int c = 0; c < 16; c++) begin
        int n;
        n = 0;
        for (int b = 0; b < 256; b++) n += int'(class_of(0, g, b) == c);
        if (n > best_count) begin
          best = c;
          best_count = n;
        end
      end
      w = '0;
      w.kind = PAR_HOT_ROW;
      w.index = PAR_INDEX_W'({6'(hot_bank(class_t'(best), class_t'(hot_key[0][g][0]))), 1'b0,
                              4'(g), 1'b0});
      par_plan.push_back(w);
      par_table_seen[table_key(w)] = 0;
      par_hot_word = table_key(w);
    end
  endfunction

  // Whether a step reads a hot-row or class word that was injected
  function automatic bit step_injected(input int lane, input issue_t is);
    thread_c t;
    par_word_t w;
    int k;
    int b;
    if (par_table_seen.size() == 0) return 0;
    t = by_entry[lane][is.entry];
    if (t == null) return 0;
    k = int'(is.svec.offset);
    b = page_mem[t.pages[k/PAGE_BYTES]][k%PAGE_BYTES];
    w = '0;
    w.kind = PAR_CLASS;
    w.lane = PAR_LANE_W'(lane);
    w.index = PAR_INDEX_W'({is.svec.slot, is.svec.group, 8'(b)});
    if (par_table_seen.exists(table_key(w))) return 1;
    for (int r = 0; r < HOT_ROWS; r++) begin
      if (is_hot_state(int'(is.svec.slot), int'(is.svec.group), is.svec.state)) begin
        w = '0;
        w.kind = PAR_HOT_ROW;
        w.index = PAR_INDEX_W'({6'(hot_bank(is.cls, class_t'(hot_key[is.svec.slot][is.svec.group][r]))),
                                is.svec.slot, is.svec.group, 1'(r)});
        if (par_table_seen.exists(table_key(w))) return 1;
        // Other words of a marked row go to the L1 too
        for (int c = 0; c < NUM_CLASSES; c++) begin
          w.index = PAR_INDEX_W'({6'(c), is.svec.slot, is.svec.group, 1'(r)});
          if (par_table_seen.exists(table_key(w))) return 1;
        end
      end
    end
    return 0;
  endfunction

  task automatic check_table_report(input par_report_t r, input par_kind_e kind);
    par_word_t w;
    if (r == '0) return;
    par_table_reports++;
    w = r.first;
    if (!r.first_valid || w.kind != kind || w.unit != 0 || r.uncorrected != 0
        || r.corrected == 0) begin
      fail($sformatf("%s parity report is malformed: %p", kind.name(), r));
    end else if (!par_table_seen.exists(table_key(w))) begin
      fail($sformatf("%s parity error on word %0h lane %0d, which was never injected", kind.name(),
                     w.index, w.lane));
    end else begin
      par_table_seen[table_key(w)]++;
    end
  endtask

  task automatic take_reload(input par_reload_t r);
    par_word_t w;
    w = '0;
    if (r.is_class) begin
      w.kind = PAR_CLASS;
      w.lane = PAR_LANE_W'(r.lane);
      w.index = PAR_INDEX_W'({r.slot, r.group, r.byte_value});
    end else begin
      w.kind = PAR_HOT_ROW;
    end
    if (r.cluster != 0) fail($sformatf("reload request of cluster %0d", r.cluster));
    if (r.is_class && !par_table_seen.exists(table_key(w))) begin
      fail($sformatf("class reload of lane %0d entry %0h, which was never injected", r.lane,
                     w.index));
    end
    foreach (reload_queue[i]) begin
      if (reload_queue[i].is_class && r.is_class && reload_queue[i].lane == r.lane &&
          {reload_queue[i].slot, reload_queue[i].group, reload_queue[i].byte_value} ==
          {r.slot, r.group, r.byte_value}) begin
        fail($sformatf("class reload of lane %0d entry %0h requested again before it was written",
                       r.lane, w.index));
      end
    end
    par_reloads++;
    reload_queue.push_back(r);
    reload_due.push_back(cycle + $urandom_range(80, 20));
  endtask

  // Write a requested reload once it is due, as the commit sequencer would
  int reload_part;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_class_wr_valid <= 1'b0;
      tb_hot_wr_valid <= 1'b0;
      reload_part = 0;
    end else begin
      tb_class_wr_valid <= 1'b0;
      tb_hot_wr_valid <= 1'b0;
      if (reload_queue.size() > 0 && reload_due[0] <= cycle && !commit_busy) begin
        par_reload_t r;
        r = reload_queue[0];
        if (r.is_class) begin
          class_wr_t c;
          c = '0;
          c.slot = r.slot;
          c.row = r.byte_value;
          c.reload = 1'b1;
          c.cluster = r.cluster;
          c.lane = r.lane;
          c.group_en[r.group] = 1'b1;
          for (int g = 0; g < NUM_GROUPS; g++) begin
            c.classes[g*CLASS_W+:CLASS_W] = class_t'(class_of(int'(r.slot), g, int'(r.byte_value)));
          end
          tb_class_wr <= c;
          tb_class_wr_valid <= 1'b1;
          void'(reload_queue.pop_front());
          void'(reload_due.pop_front());
        end else begin
          hot_wr_t h;
          addr_t a;
          int st;
          int s;
          int g;
          s = int'(r.slot);
          g = int'(r.group);
          st = (r.row == 0) ? start_state[s][g] : hot_state[s][g];
          a = table_base(s, g) | (addr_t'(st) << (row_shift[s][g] + 2)) | (addr_t'(reload_part) << 6);
          h = '0;
          h.reload = 1'b1;
          h.cluster = r.cluster;
          h.slot = r.slot;
          h.group = r.group;
          h.row = r.row;
          h.part = ROW_PART_W'(reload_part);
          h.key = class_t'(hot_key[s][g][r.row]);
          h.word_offset = a[LINE_OFFSET_W-1:2];
          h.data = commit_line(a[ADDR_W-1:LINE_OFFSET_W]);
          tb_hot_wr <= h;
          tb_hot_wr_valid <= 1'b1;
          reload_part++;
          h.row_done = reload_part * LINE_WORDS >= (1 << row_shift[s][g]);
          tb_hot_wr <= h;
          if (h.row_done) begin
            reload_part = 0;
            void'(reload_queue.pop_front());
            void'(reload_due.pop_front());
          end
        end
      end
    end
  end

  task automatic final_par_checks();
    if (par_table_seen.size() > 0) begin
      $display("tb_cluster: table parity: %0d armed, %0d injected, %0d reports, %0d reloads",
               par_arms, par_pulses, par_table_reports, par_reloads);
      if (par_pulses != par_arms || par_plan.size() > 0) fail("planned injections not all stored");
      // Random bytes read each class word only a few times, so the hot word must be
      // read back and the class words are counted
      par_class_read = 0;
      foreach (par_table_seen[k]) begin
        if (k != par_hot_word && par_table_seen[k] > 0) par_class_read++;
      end
      if ($test$plusargs("par_hot") && par_table_seen[par_hot_word] == 0) begin
        fail("injected hot-row word never read back");
      end
      expect_cover("par_class_read", par_class_read);
      if (dut.u_hot.invalid_r != '0) fail("hot rows still marked invalid at the end");
      if (dut.class_wait != '0) fail("lanes still wait for a class reload at the end");
      if (reload_queue.size() > 0) fail("reloads left unwritten at the end");
      expect_cover("par_table", par_table_reports);
      expect_cover("par_reload", par_reloads);
    end
    if (par_fail_reads > 0) begin
      $display(
          "tb_cluster: %0d failed L1 reads: %0d converted, %0d joined, %0d lost to a lower bank, %0d lost after a drop, %0d held",
          par_fail_reads, par_converts, par_joins, par_lower_losses, par_drop_losses,
          par_busy_held);
      $display("tb_cluster: %0d failed L1 reads found every MSHR busy", par_busy_reads);
    end
    if (scenario == "parbusy") begin
      $display(
          "tb_cluster: MSHR-busy parity: %0d rounds, %0d skipped, %0d injections armed, %0d stored, %0d read back",
          rounds_done, rounds_skipped, par_arms, par_pulses, injection_read.num());
      if (par_pulses != par_arms) begin
        fail($sformatf("%0d injections armed, %0d stored", par_arms, par_pulses));
      end
      if (rounds_done == 0 || par_pulses == 0) fail("no parity round was completed");
      if (par_busy_reads == 0) fail("no failed L1 read found every MSHR busy");
      if (par_busy_held == 0) fail("no failed L1 read was held for an MSHR");
      expect_cover("par_join", par_joins);
      expect_cover("par_convert", par_converts);
    end
    if (!par_l1) return;
    $display("tb_cluster: L1 parity: %0d groups, %0d armed, %0d injected, %0d reports", par_groups,
             par_arms, par_pulses, par_reports);
    if (par_pulses != par_arms) fail($sformatf("%0d injections armed, %0d stored", par_arms,
                                                par_pulses));
    for (int g = 0; g < par_arms; g++) begin
      if (!par_group_seen.exists(g)) fail($sformatf("injection %0d was never read back", g));
    end
    expect_cover("par_l1", par_reports);
    expect_cover("par_bcast", par_bcast);
    expect_cover("par_repeat", par_repeat);
  endtask

endmodule
