// ============================================================================
// tb_deq.sv : dequeue and port arbiter testbench
// ============================================================================

module tb_deq;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer RATE_W       = 16;
  localparam integer BURST_W      = 24;
  localparam integer MAX_DEBIT    = 16383 + 127 + 255;
  localparam integer MARK_PERIOD  = 256;
  localparam integer MARK_KEEP    = 160;
  localparam integer PAUSE_DELAY  = 3;
  localparam integer PRIO_LATENCY = 4;

  localparam [RATE_W-1:0] RATE_25G  = 16'd2000;   // 7.8125 bytes per cycle
  localparam [RATE_W-1:0] RATE_100G = 16'd8000;   // 31.25 bytes per cycle
  localparam [RATE_W-1:0] RATE_MAX  = 16'hFFFF;

  typedef logic [FET_W-1:0] record_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [TIME_W-1:0]            now = '0;
  logic                         cfg_mode_100g = 1'b0;
  logic [NUM_PORTS*RATE_W-1:0]  cfg_port_rate = '0;
  logic [NUM_PORTS*BURST_W-1:0] cfg_port_burst = '0;
  logic [NUM_PORTS-1:0]         port_pause = '0;
  logic                         qtb_deq_valid = 1'b0;
  logic [FET_W-1:0]             qtb_deq_data = '0;
  logic                         m_axis_deq_tready = 1'b0;
  wire                          m_axis_deq_tvalid;
  wire  [ENQ_W-1:0]             m_axis_deq_tdata;
  wire  [PORT_W-1:0]            m_axis_deq_tdest;
  wire  [0:0]                   m_axis_deq_tuser;
  wire                          deq_rel_valid;
  wire  [FET_W-1:0]             deq_rel_data;
  wire  [TIME_W-1:0]            deq_rel_time;
  wire  [NUM_PORTS*HR_W-1:0]    deq_sch_budget;

  always #5 clk = ~clk;

  etm_deq u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .cfg_mode_100g    (cfg_mode_100g),
      .cfg_port_rate    (cfg_port_rate),
      .cfg_port_burst   (cfg_port_burst),
      .port_pause       (port_pause),
      .qtb_deq_valid    (qtb_deq_valid),
      .qtb_deq_data     (qtb_deq_data),
      .m_axis_deq_tvalid(m_axis_deq_tvalid),
      .m_axis_deq_tready(m_axis_deq_tready),
      .m_axis_deq_tdata (m_axis_deq_tdata),
      .m_axis_deq_tdest (m_axis_deq_tdest),
      .m_axis_deq_tuser (m_axis_deq_tuser),
      .deq_rel_valid    (deq_rel_valid),
      .deq_rel_data     (deq_rel_data),
      .deq_rel_time     (deq_rel_time),
      .deq_sch_budget   (deq_sch_budget)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string       test_name;
  longint      cycle = 0;
  longint      max_cycles = 400000;
  int unsigned checks = 0;
  int unsigned errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors >= 50) $fatal(1, "Stopped after %0d errors", errors);
    end
  endtask

  function automatic int port_of(input record_t record);
    return int'(record[DEC_PORT_LSB+:PORT_W]);
  endfunction

  function automatic int class_of(input record_t record);
    return record[DEC_PRIO_BIT] ? 1 : 0;
  endfunction

  function automatic longint debit_of(input record_t record);
    return longint'(record[DEC_DEBIT_LSB+:DEBIT_W]);
  endfunction

  function automatic logic [31:0] handle_of(input record_t record);
    return record[FET_HANDLE_LSB+:HANDLE_W];
  endfunction

  function automatic longint rate_of(input int port);
    return longint'(cfg_port_rate[port*RATE_W+:RATE_W]);
  endfunction

  function automatic longint burst_of(input int port);
    return longint'(cfg_port_burst[port*BURST_W+:BURST_W]);
  endfunction

  // ==========================================================================
  // Stimulus knobs
  // ==========================================================================
  int unsigned load_prio[NUM_PORTS];     // per mille of cycles
  int unsigned load_normal[NUM_PORTS];
  int unsigned len_min = 64;
  int unsigned len_max = 1518;
  int unsigned extra_max = 40;
  int unsigned gap_min = 0;
  int unsigned gap_max = 0;
  int unsigned ready_per_mille = 1000;
  bit          traffic_on = 1'b0;
  bit          stall = 1'b0;
  bit          inject_request = 1'b0;
  int          inject_port = 0;

  int unsigned credit_used[NUM_PORTS][2];
  logic [31:0] serial = 32'd1;
  int unsigned gap_left = 0;

  function automatic record_t make_record(input int port, input bit prio);
    record_t     record;
    int unsigned len;
    int unsigned debit;
    record = '0;
    len    = $urandom_range(len_max, len_min);
    debit  = len + $urandom_range(extra_max, 0);
    if (debit > MAX_DEBIT) debit = MAX_DEBIT;
    record[DEC_TAG_LSB+:TAG_W]      = TAG_W'($urandom);
    record[DEC_PORT_LSB+:PORT_W]    = PORT_W'(port);
    record[DEC_PRIO_BIT]            = prio;
    record[DEC_GROUP_LSB+:GROUP_W]  = GROUP_W'($urandom);
    record[DEC_SUB_LSB+:SUB_W]      = SUB_W'($urandom);
    record[DEC_QUEUE_LSB+:QUEUE_W]  = QUEUE_W'($urandom);
    record[DEC_LEN_LSB+:LEN_W]      = LEN_W'(len);
    record[DEC_DEBIT_LSB+:DEBIT_W]  = DEBIT_W'(debit);
    record[DEC_CFLAG_LSB+:3]        = 3'($urandom);
    record[DEC_GBAND_LSB+:6]        = 6'($urandom);
    record[FET_DESC_LSB+:DESC_W]    = DESC_W'($urandom);
    record[FET_HANDLE_LSB+:HANDLE_W] = serial;
    record[FET_COLOR_LSB+:COLOR_W]  = COLOR_W'($urandom);
    record[FET_ERR_BIT]             = ($urandom_range(15, 0) == 0);
    serial = serial + 1;
    return record;
  endfunction

  // ==========================================================================
  // Scoreboard of sent descriptors
  // ==========================================================================
  logic [31:0] expected_handle[NUM_PORTS][2][$];
  longint      sent_count = 0;
  longint      released_count = 0;

  // Priority injections waiting for their presentation
  logic [31:0] inject_handle[$];
  longint      inject_cycle[$];
  longint      prio_latency_max = 0;

  // ==========================================================================
  // Driver
  // ==========================================================================
  always @(negedge clk) begin
    int candidate_port[$];
    int candidate_class[$];
    int pick;
    record_t record;

    if (rst_n) now <= now + 1'b1;

    m_axis_deq_tready <= !stall && ($urandom_range(999, 0) < ready_per_mille);

    candidate_port.delete();
    candidate_class.delete();
    qtb_deq_valid <= 1'b0;
    if (!rst_n) begin
      gap_left = 0;
    end else if (inject_request && credit_used[inject_port][1] < PRIO_CREDIT) begin
      record = make_record(inject_port, 1'b1);
      send(record);
      inject_handle.push_back(handle_of(record));
      inject_cycle.push_back(cycle + 1);
      inject_request = 1'b0;
    end else if (traffic_on && gap_left == 0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cfg_mode_100g && p != 0) continue;
        if (credit_used[p][1] < PRIO_CREDIT && $urandom_range(999, 0) < load_prio[p]) begin
          candidate_port.push_back(p);
          candidate_class.push_back(1);
        end
        if (credit_used[p][0] < NORMAL_CREDIT && $urandom_range(999, 0) < load_normal[p]) begin
          candidate_port.push_back(p);
          candidate_class.push_back(0);
        end
      end
      if (candidate_port.size() > 0) begin
        pick = $urandom_range(candidate_port.size() - 1, 0);
        send(make_record(candidate_port[pick], candidate_class[pick] == 1));
        gap_left = $urandom_range(gap_max, gap_min);
      end
    end else if (gap_left > 0) begin
      gap_left--;
    end
  end

  task automatic send(input record_t record);
    qtb_deq_valid <= 1'b1;
    qtb_deq_data  <= record;
    credit_used[port_of(record)][class_of(record)]++;
    expected_handle[port_of(record)][class_of(record)].push_back(handle_of(record));
    sent_count++;
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Cycle model of the arbiter: staging per port and class, byte budgets in
  // 1/256 bytes, two-flop pause, one output register loaded only when empty,
  // round robin per class starting at port 0 after reset.
  record_t              model_prio[NUM_PORTS][$];
  record_t              model_normal[NUM_PORTS][$];
  longint               model_budget[NUM_PORTS];
  longint               model_ahead[NUM_PORTS];
  logic [NUM_PORTS-1:0] model_pause_meta;
  logic [NUM_PORTS-1:0] model_pause_sync;
  bit                   model_out_valid;
  record_t              model_out_record;
  int                   model_prio_last;
  int                   model_normal_last;
  bit                   model_rel_valid;
  record_t              model_rel_record;
  logic [TIME_W-1:0]    model_rel_time;

  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model_prio[p].delete();
      model_normal[p].delete();
      model_budget[p] = 0;
      model_ahead[p]  = 0;
    end
    model_pause_meta  = '0;
    model_pause_sync  = '0;
    model_out_valid   = 1'b0;
    model_prio_last   = NUM_PORTS - 1;
    model_normal_last = NUM_PORTS - 1;
    model_rel_valid   = 1'b0;
  endtask

  function automatic bit model_open(input int port);
    if (cfg_mode_100g && port != 0) return 1'b0;
    return !model_pause_sync[port] && model_budget[port] >= 0;
  endfunction

  task automatic model_step();
    bit      handshake;
    bit      picked;
    int      port;
    record_t record;
    longint  level;

    handshake = model_out_valid && m_axis_deq_tready;

    model_rel_valid = handshake;
    if (handshake) begin
      model_rel_record = model_out_record;
      model_rel_time   = now;
    end

    picked = 1'b0;
    if (!model_out_valid) begin
      for (int step = 1; step <= NUM_PORTS && !picked; step++) begin
        port = (model_prio_last + step) % NUM_PORTS;
        if (model_open(port) && model_prio[port].size() > 0) begin
          record          = model_prio[port].pop_front();
          model_prio_last = port;
          picked          = 1'b1;
        end
      end
      for (int step = 1; step <= NUM_PORTS && !picked; step++) begin
        port = (model_normal_last + step) % NUM_PORTS;
        if (model_open(port) && model_normal[port].size() > 0) begin
          record            = model_normal[port].pop_front();
          model_normal_last = port;
          picked            = 1'b1;
        end
      end
    end

    // Budget ahead for the scheduler: 16 cycles of refill, capped, in whole
    // bytes rounded down
    for (int p = 0; p < NUM_PORTS; p++) begin
      level = model_budget[p] + 16 * rate_of(p);
      if (level > burst_of(p) * 256) level = burst_of(p) * 256;
      model_ahead[p] = level >>> 8;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      level = model_budget[p] + rate_of(p);
      if (level > burst_of(p) * 256) level = burst_of(p) * 256;
      if (handshake && port_of(model_out_record) == p) level -= debit_of(model_out_record) * 256;
      model_budget[p] = level;
    end

    if (picked) begin
      model_out_valid  = 1'b1;
      model_out_record = record;
    end else if (handshake) begin
      model_out_valid = 1'b0;
    end

    if (qtb_deq_valid) begin
      if (qtb_deq_data[DEC_PRIO_BIT]) model_prio[port_of(qtb_deq_data)].push_back(qtb_deq_data);
      else model_normal[port_of(qtb_deq_data)].push_back(qtb_deq_data);
    end

    model_pause_sync = model_pause_meta;
    model_pause_meta = port_pause;
  endtask

  function automatic logic [ENQ_W-1:0] stream_word(input record_t record);
    logic [ENQ_W-1:0] word;
    word = '0;
    word[ENQ_HANDLE_LSB+:HANDLE_W] = record[FET_HANDLE_LSB+:HANDLE_W];
    word[ENQ_QUEUE_LSB+:QUEUE_W]   = record[DEC_QUEUE_LSB+:QUEUE_W];
    word[ENQ_LEN_LSB+:LEN_W]       = record[DEC_LEN_LSB+:LEN_W];
    word[ENQ_COLOR_LSB+:COLOR_W]   = record[FET_COLOR_LSB+:COLOR_W];
    return word;
  endfunction

  // ==========================================================================
  // Monitors and checks
  // ==========================================================================
  typedef struct {
    longint at;
    longint bytes;
  } mark_t;

  longint               bytes_sent[NUM_PORTS];
  mark_t                marks[NUM_PORTS][$];
  longint               last_reconfig = 0;
  logic [NUM_PORTS-1:0] pause_history[PAUSE_DELAY];
  bit                   tvalid_before = 1'b0;
  longint               stall_start = -1;
  logic [ENQ_W-1:0]     stall_word;
  longint               stall_releases = 0;

  task automatic compare_outputs();
    check(m_axis_deq_tvalid === model_out_valid, "TVALID differs from the model");
    if (model_out_valid && m_axis_deq_tvalid) begin
      check(m_axis_deq_tdata === stream_word(model_out_record), $sformatf(
            "TDATA %h, model %h", m_axis_deq_tdata, stream_word(model_out_record)));
      check(m_axis_deq_tdest === model_out_record[DEC_PORT_LSB+:PORT_W],
            "TDEST differs from the model");
      check(m_axis_deq_tuser === model_out_record[FET_ERR_BIT], "TUSER differs from the model");
    end
    check(deq_rel_valid === model_rel_valid, "Release strobe differs from the model");
    for (int p = 0; p < NUM_PORTS; p++) begin
      check($signed(deq_sch_budget[p*HR_W+:HR_W]) == model_ahead[p], $sformatf(
            "Port %0d budget ahead %0d, model %0d", p, $signed(deq_sch_budget[p*HR_W+:HR_W]),
            model_ahead[p]));
    end
    if (model_rel_valid && deq_rel_valid) begin
      check(deq_rel_data === model_rel_record, "Release record differs from the model");
      check(deq_rel_time === model_rel_time, "Release time differs from the model");
    end
  endtask

  task automatic monitor();
    int          port;
    int          traffic_class;
    logic [31:0] handle;
    longint      allowed;
    bit          handshake;

    handshake = m_axis_deq_tvalid && m_axis_deq_tready;

    // Order and exactly once
    if (deq_rel_valid) begin
      port          = port_of(deq_rel_data);
      traffic_class = class_of(deq_rel_data);
      handle        = handle_of(deq_rel_data);
      released_count++;
      if (expected_handle[port][traffic_class].size() == 0) begin
        check(1'b0, $sformatf("Release of handle %0d never sent", handle));
      end else begin
        check(expected_handle[port][traffic_class][0] == handle, $sformatf(
              "Port %0d class %0d released handle %0d, expected %0d", port, traffic_class, handle,
              expected_handle[port][traffic_class][0]));
        void'(expected_handle[port][traffic_class].pop_front());
      end
      if (credit_used[port][traffic_class] > 0) credit_used[port][traffic_class]--;
    end

    // New presentations: pause rule and priority injections
    if (m_axis_deq_tvalid && !tvalid_before) begin
      port = int'(m_axis_deq_tdest);
      check(!pause_history[PAUSE_DELAY-1][port], $sformatf(
            "Port %0d presented %0d cycles after its pause", port, PAUSE_DELAY));
      if (inject_handle.size() > 0 && cycle >= inject_cycle[0] + 2) begin
        check(m_axis_deq_tdata[ENQ_HANDLE_LSB+:HANDLE_W] == inject_handle[0],
              "Staged priority descriptor was not presented first");
      end
    end
    if (handshake && inject_handle.size() > 0 &&
        m_axis_deq_tdata[ENQ_HANDLE_LSB+:HANDLE_W] == inject_handle[0]) begin
      if (cycle - inject_cycle[0] > prio_latency_max) prio_latency_max = cycle - inject_cycle[0];
      void'(inject_handle.pop_front());
      void'(inject_cycle.pop_front());
    end

    // Held stream and no release during a stall
    if (stall && m_axis_deq_tvalid) begin
      if (stall_start < 0) begin
        stall_start = cycle;
        stall_word  = m_axis_deq_tdata;
      end else begin
        check(m_axis_deq_tdata == stall_word, "TDATA changed during the stall");
        if (cycle > stall_start + 1 && deq_rel_valid) stall_releases++;
      end
    end else if (!stall) begin
      stall_start = -1;
    end

    // Budget bound over every window since a mark
    if (handshake) begin
      port = int'(m_axis_deq_tdest);
      bytes_sent[port] += debit_of(model_out_record);
      for (int i = 0; i < marks[port].size(); i++) begin
        allowed = burst_of(port) + (rate_of(port) * (cycle - marks[port][i].at + 1) + 255) / 256
                + debit_of(model_out_record);
        check(bytes_sent[port] - marks[port][i].bytes <= allowed, $sformatf(
              "Port %0d sent %0d bytes since cycle %0d, bound %0d", port,
              bytes_sent[port] - marks[port][i].bytes, marks[port][i].at, allowed));
      end
    end
    if (cycle % MARK_PERIOD == 0 && cycle > last_reconfig + 1) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        marks[p].push_back('{at: cycle + 1, bytes: bytes_sent[p]});
        if (marks[p].size() > MARK_KEEP) void'(marks[p].pop_front());
      end
    end

    tvalid_before = m_axis_deq_tvalid && !handshake;
    for (int i = PAUSE_DELAY - 1; i > 0; i--) pause_history[i] = pause_history[i-1];
    pause_history[0] = port_pause;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "Watchdog: %0d cycles", max_cycles);
    if (!rst_n) begin
      model_reset();
      for (int i = 0; i < PAUSE_DELAY; i++) pause_history[i] = '0;
    end else begin
      compare_outputs();
      monitor();
      model_step();
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================
  // The sequence moves just after the rising edge, clear of the driver
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic set_port(input int port, input logic [RATE_W-1:0] rate,
                          input logic [BURST_W-1:0] burst);
    cfg_port_rate[port*RATE_W+:RATE_W]    = rate;
    cfg_port_burst[port*BURST_W+:BURST_W] = burst;
    last_reconfig = cycle;
    for (int p = 0; p < NUM_PORTS; p++) marks[p].delete();
  endtask

  task automatic set_load(input int port, input int unsigned prio, input int unsigned normal);
    load_prio[port]   = prio;
    load_normal[port] = normal;
  endtask

  task automatic clear_books();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < 2; c++) begin
        credit_used[p][c] = 0;
        expected_handle[p][c].delete();
      end
      marks[p].delete();
    end
    inject_handle.delete();
    inject_cycle.delete();
    last_reconfig = cycle;
  endtask

  task automatic apply_reset(input int length);
    rst_n      = 1'b0;
    traffic_on = 1'b0;
    stall      = 1'b0;
    port_pause = '0;
    clear_books();
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  // Open every port, stop new traffic and wait for every credit to return
  task automatic drain();
    longint limit;
    traffic_on      = 1'b0;
    stall           = 1'b0;
    ready_per_mille = 1000;
    port_pause      = '0;
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, RATE_MAX, 24'hFFFFFF);
    limit = cycle + 20000;
    while (cycle < limit) begin
      bit busy;
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) busy |= (credit_used[p][0] + credit_used[p][1]) != 0;
      if (!busy && !m_axis_deq_tvalid && !deq_rel_valid) break;
      wait_cycles(1);
    end
    wait_cycles(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < 2; c++) begin
        check(expected_handle[p][c].size() == 0, $sformatf(
              "Port %0d class %0d kept %0d descriptors", p, c, expected_handle[p][c].size()));
      end
    end
    check(inject_handle.size() == 0, "Priority injection never handshaken");
  endtask

  task automatic measure_rate(input int port, input longint from_cycle, input longint from_bytes,
                              input string name);
    real expected;
    real error;
    longint span;
    span     = cycle - from_cycle;
    expected = real'(rate_of(port)) * real'(span) / 256.0;
    error    = 100.0 * (real'(bytes_sent[port] - from_bytes) - expected) / expected;
    if (error < 0) error = -error;
    $display("FIGURE %s %0.4f %% target 0.5 %s", name, error, (error <= 0.5) ? "MET" : "MISSED");
    check(error <= 0.5, $sformatf("%s rate error %0.4f %%", name, error));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_pause();
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_port(p, RATE_25G, 24'd4096);
      set_load(p, 20, 1000);
    end
    traffic_on = 1'b1;
    wait_cycles(3000);
    port_pause[1] = 1'b1;
    wait_cycles(20000);
    port_pause[1] = 1'b0;
    wait_cycles(3000);
    port_pause[0] = 1'b1;
    port_pause[2] = 1'b1;
    wait_cycles(2000);
    port_pause[3] = 1'b1;
    wait_cycles(500);
    port_pause = '0;
    wait_cycles(3000);
    for (int i = 0; i < 200; i++) begin
      port_pause = NUM_PORTS'($urandom);
      wait_cycles($urandom_range(40, 1));
    end
    port_pause = '0;
    wait_cycles(2000);
  endtask

  task automatic test_stall();
    int stall_length;
    if (!$value$plusargs("STALL=%d", stall_length)) stall_length = 400000;
    max_cycles = stall_length + 60000;
    set_port(0, RATE_25G, 24'd2048);
    set_load(0, 10, 1000);
    ready_per_mille = 700;
    traffic_on = 1'b1;
    wait_cycles(8000);
    stall = 1'b1;
    wait_cycles(stall_length);
    check(stall_start >= 0, "No descriptor presented during the stall");
    check(stall_releases == 0, $sformatf("%0d releases during the stall", stall_releases));
    check(credit_used[0][0] == NORMAL_CREDIT, "Staging not full during the stall");
    stall = 1'b0;
    ready_per_mille = 1000;
    wait_cycles(8000);
  endtask

  task automatic test_rate(input bit mode_100g);
    longint from_cycle;
    longint from_bytes[NUM_PORTS];
    cfg_mode_100g = mode_100g;
    max_cycles = 300000;
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_port(p, mode_100g ? RATE_100G : RATE_25G, 24'd9216);
      set_load(p, 0, (mode_100g && p != 0) ? 0 : 1000);
    end
    if (mode_100g) begin
      len_min = 64;
      len_max = 1518;
    end
    traffic_on = 1'b1;
    wait_cycles(4000);
    from_cycle = cycle;
    for (int p = 0; p < NUM_PORTS; p++) from_bytes[p] = bytes_sent[p];
    wait_cycles(200000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mode_100g && p != 0) begin
        check(bytes_sent[p] == from_bytes[p], "Traffic on an unused port in 1x100G mode");
      end else begin
        measure_rate(p, from_cycle, from_bytes[p], $sformatf("deq_%s_port%0d_rate_error",
                     mode_100g ? "100g" : "25g", p));
      end
    end

    // Minimum-size packets
    len_min   = 64;
    len_max   = 64;
    extra_max = 20;
    wait_cycles(2000);
    from_cycle = cycle;
    for (int p = 0; p < NUM_PORTS; p++) from_bytes[p] = bytes_sent[p];
    wait_cycles(40000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!mode_100g || p == 0) begin
        measure_rate(p, from_cycle, from_bytes[p], $sformatf("deq_%s_port%0d_small_rate_error",
                     mode_100g ? "100g" : "25g", p));
      end
    end
  endtask

  task automatic test_prio(input bit mode_100g);
    int target;
    cfg_mode_100g = mode_100g;
    target = mode_100g ? 0 : NUM_PORTS - 1;
    len_min = 64;
    len_max = 400;
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_port(p, RATE_MAX, 24'd65536);
      set_load(p, 0, (p == target && !mode_100g) ? 0 : 1000);
    end
    traffic_on = 1'b1;
    wait_cycles(2000);
    for (int i = 0; i < 400; i++) begin
      inject_port    = target;
      inject_request = 1'b1;
      wait_cycles($urandom_range(60, 20));
    end
    check(inject_handle.size() == 0, "Priority injection outstanding");
    $display("FIGURE deq_%s_prio_latency %0d cycles target %0d %s", mode_100g ? "100g" : "25g",
             prio_latency_max, PRIO_LATENCY, (prio_latency_max <= PRIO_LATENCY) ? "MET" : "MISSED");
    check(prio_latency_max <= PRIO_LATENCY,
          $sformatf("Priority latency %0d cycles", prio_latency_max));

    // Same again under random back-pressure, order only
    ready_per_mille = 600;
    prio_latency_max = 0;
    for (int i = 0; i < 200; i++) begin
      inject_port    = target;
      inject_request = 1'b1;
      wait_cycles($urandom_range(60, 20));
    end
    ready_per_mille = 1000;
  endtask

  task automatic random_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [RATE_W-1:0]  rate;
      logic [BURST_W-1:0] burst;
      case ($urandom_range(7, 0))
        0: rate = 16'd0;
        1: rate = RATE_25G;
        2: rate = RATE_100G;
        3: rate = RATE_MAX;
        default: rate = RATE_W'($urandom_range(20000, 16));
      endcase
      case ($urandom_range(5, 0))
        0: burst = 24'd0;
        1: burst = 24'hFFFFFF;
        2: burst = BURST_W'($urandom_range(400, 1));
        default: burst = BURST_W'($urandom_range(40000, 256));
      endcase
      set_port(p, rate, burst);
      set_load(p, $urandom_range(3, 0) == 0 ? 0 : $urandom_range(300, 0),
               $urandom_range(4, 0) == 0 ? 0 : $urandom_range(1000, 0));
    end
    case ($urandom_range(3, 0))
      0: ready_per_mille = 1000;
      1: ready_per_mille = 900;
      2: ready_per_mille = 500;
      default: ready_per_mille = 100;
    endcase
    gap_min = 0;
    gap_max = $urandom_range(4, 0);
    len_min = $urandom_range(200, 1);
    len_max = len_min + $urandom_range(9216, 0);
    extra_max = $urandom_range(MAX_DEBIT - len_max > 400 ? 400 : MAX_DEBIT - len_max, 0);
  endtask

  task automatic test_random();
    int epochs;
    bit mid_reset;
    if (!$value$plusargs("EPOCHS=%d", epochs)) epochs = 24;
    mid_reset = $test$plusargs("MID_RESET");
    cfg_mode_100g = $test$plusargs("MODE100");
    max_cycles = epochs * 12000 + 40000;
    traffic_on = 1'b1;
    for (int e = 0; e < epochs; e++) begin
      random_config();
      for (int i = 0; i < 40; i++) begin
        case ($urandom_range(9, 0))
          0: port_pause = NUM_PORTS'($urandom);
          1: port_pause = '0;
          2: stall = ($urandom_range(3, 0) == 0);
          default: stall = 1'b0;
        endcase
        wait_cycles($urandom_range(400, 1));
      end
      stall = 1'b0;
      if (mid_reset && e % 6 == 5) begin
        apply_reset($urandom_range(4, 1));

        // Access in the first cycle out of reset
        inject_port    = cfg_mode_100g ? 0 : $urandom_range(NUM_PORTS - 1, 0);
        inject_request = 1'b1;
        traffic_on     = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_load(p, 0, 0);
      bytes_sent[p] = 0;
    end
    for (int i = 0; i < PAUSE_DELAY; i++) pause_history[i] = '0;
    clear_books();

    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    case (test_name)
      "pause":     test_pause();
      "stall":     test_stall();
      "rate25":    test_rate(1'b0);
      "rate100":   test_rate(1'b1);
      "prio25":    test_prio(1'b0);
      "prio100":   test_prio(1'b1);
      "random":    test_random();
      default:     $fatal(1, "Unknown test %s", test_name);
    endcase
    drain();

    check(sent_count > 0 && released_count > 0, "No traffic");
    $display("%0d descriptors sent, %0d released", sent_count, released_count);
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
