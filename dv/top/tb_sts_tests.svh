// ============================================================================
// tb_sts_tests.svh : statistics tests under drops of every reason
// ============================================================================

  // ==========================================================================
  // Read-and-clear offsets seen at the ports
  // ==========================================================================
  // Offset of a release or drop handshake from the TBL_CMD handshake of a
  // read-and-clear on a node that the event updates. A drop is placed at its
  // enqueue handshake, once its handle has come back on the free-return
  // stream.
  localparam int CLEAR_FIRST = -8;
  localparam int CLEAR_LAST = 24;
  localparam int CLEAR_BINS = CLEAR_LAST - CLEAR_FIRST + 1;
  localparam int KIND_RELEASE = 0;
  localparam int KIND_DROP = 1;

  typedef struct {
    longint cycle;
    int     kind;
    int     queue;
  } counter_event_t;

  longint         clear_starts[int][$];
  int             clear_hits[2][2][CLEAR_BINS];
  counter_event_t counter_events[$];
  longint         enqueue_time_of[int];
  int             enqueue_queue_of[int];
  bit             axil_aw_seen = 1'b0;
  bit             axil_w_seen = 1'b0;
  int             axil_aw_addr;
  int             axil_w_data;
  int             axil_index = 0;
  bit             clear_open = 1'b0;
  longint         clear_start = 0;
  longint         clear_latency_max = 0;
  int             clear_count = 0;
  longint         last_event_time[2];
  int             last_event_queue[2];
  bit             touched_queue[int];
  bit             alias_queue[int];

  function automatic int clear_key(int table_id, int index);
    return table_id * 65536 + index;
  endfunction

  function automatic int counter_table(int kind, int level);
    return kind == KIND_DROP ? (level ? TBL_SUB_DROPS : TBL_QUEUE_DROPS)
                             : (level ? TBL_SUB_STATS : TBL_QUEUE_STATS);
  endfunction

  function automatic void clear_match(counter_event_t event_seen);
    for (int level = 0; level < 2; level++) begin
      int node = level ? event_seen.queue / QUEUES_PER_SUBSCRIBER : event_seen.queue;
      int key = clear_key(counter_table(event_seen.kind, level), node);
      if (!clear_starts.exists(key)) continue;
      for (int i = 0; i < clear_starts[key].size(); i++) begin
        longint offset = event_seen.cycle - clear_starts[key][i];
        if (offset >= CLEAR_FIRST && offset <= CLEAR_LAST)
          clear_hits[event_seen.kind][level][offset-CLEAR_FIRST]++;
      end
    end
  endfunction

  always @(posedge clk) begin
    longint         t;
    int             handle;
    counter_event_t event_seen;
    t = now();
    if (in_reset) begin
      clear_starts.delete();
      counter_events.delete();
      enqueue_time_of.delete();
      enqueue_queue_of.delete();
      axil_aw_seen = 1'b0;
      axil_w_seen = 1'b0;
      clear_open = 1'b0;
    end else if (model_live) begin

      // TBL_INDEX and TBL_CMD writes
      if (awvalid && awready) begin
        axil_aw_seen = 1'b1;
        axil_aw_addr = int'(awaddr);
      end
      if (wvalid && wready) begin
        axil_w_seen = 1'b1;
        axil_w_data = int'(wdata);
      end
      if (bvalid && bready && clear_open) begin
        clear_open = 1'b0;
        if (t - clear_start > clear_latency_max) clear_latency_max = t - clear_start;
      end
      if (axil_aw_seen && axil_w_seen) begin
        axil_aw_seen = 1'b0;
        axil_w_seen = 1'b0;
        if (axil_aw_addr == REG_TBL_INDEX) axil_index = axil_w_data & 16'hFFFF;
        if (axil_aw_addr == REG_TBL_CMD && axil_w_data[9] && !axil_w_data[8] &&
            axil_w_data[3:0] >= TBL_QUEUE_STATS && axil_w_data[3:0] <= TBL_SUB_DROPS) begin
          clear_starts[clear_key(axil_w_data[3:0], axil_index)].push_back(t);
          clear_open = 1'b1;
          clear_start = t;
          clear_count++;
        end
      end

      // Releases and drops
      if (enq_tvalid && enq_tready) begin
        handle = int'(enq_tdata[31:0]);
        enqueue_time_of[handle] = t;
        enqueue_queue_of[handle] = int'(enq_tdata[47:32]);
        if (enq_tdata[47:32] < NUM_QUEUES) touched_queue[int'(enq_tdata[47:32])] = 1'b1;
        else alias_queue[int'(enq_tdata[47:32]) % NUM_QUEUES] = 1'b1;
      end
      if (deq_tvalid && deq_tready) begin
        event_seen = '{t, KIND_RELEASE, int'(deq_tdata[47:32])};
        counter_events.push_back(event_seen);
        last_event_time[KIND_RELEASE] = t;
        last_event_queue[KIND_RELEASE] = event_seen.queue;
      end
      if (free_tvalid && free_tready && enqueue_time_of.exists(int'(free_tdata))) begin
        handle = int'(free_tdata);
        if (enqueue_queue_of[handle] < NUM_QUEUES) begin
          event_seen = '{enqueue_time_of[handle], KIND_DROP, enqueue_queue_of[handle]};
          counter_events.push_back(event_seen);
          last_event_time[KIND_DROP] = event_seen.cycle;
          last_event_queue[KIND_DROP] = event_seen.queue;
        end
        enqueue_time_of.delete(handle);
        enqueue_queue_of.delete(handle);
      end

      // Match once every command that can follow an event is known
      for (int i = 0; i < counter_events.size();) begin
        if (counter_events[i].cycle < t + CLEAR_FIRST) begin
          clear_match(counter_events[i]);
          counter_events.delete(i);
        end else begin
          i++;
        end
      end
    end
  end

  function automatic int clear_bins_hit(int kind, int level, int last);
    int hit = 0;
    for (int offset = CLEAR_FIRST; offset <= last; offset++)
      if (clear_hits[kind][level][offset-CLEAR_FIRST] > 0) hit++;
    return hit;
  endfunction

  function automatic string clear_missing(int kind, int level, int last);
    string text = "";
    for (int offset = CLEAR_FIRST; offset <= last; offset++)
      if (clear_hits[kind][level][offset-CLEAR_FIRST] == 0) text = {text, $sformatf(" %0d", offset)};
    return text;
  endfunction

  function automatic int clear_missing_count();
    int missing = 0;
    for (int kind = 0; kind < 2; kind++)
      for (int level = 0; level < 2; level++)
        missing += CLEAR_BINS - clear_bins_hit(kind, level, CLEAR_LAST);
    return missing;
  endfunction

  function automatic void clear_summary();
    string names[2] = '{"release", "drop"};
    string levels[2] = '{"queue", "subscriber"};
    $display("read-and-clear commands %0d, longest %0d cycles from TBL_CMD to its response",
             clear_count, clear_latency_max);
    for (int kind = 0; kind < 2; kind++)
      for (int level = 0; level < 2; level++)
        $display("clear offsets, %s on the %s: %0d of %0d from %0d to %0d, missing:%s",
                 names[kind], levels[level], clear_bins_hit(kind, level, CLEAR_LAST), CLEAR_BINS,
                 CLEAR_FIRST, CLEAR_LAST, clear_missing(kind, level, CLEAR_LAST));
  endfunction

  // Other tests that clear counters report their offsets too
  final if (clear_count > 0 && test_name.substr(0, 3) != "sts_") clear_summary();

  // ==========================================================================
  // Common pieces
  // ==========================================================================
  string reason_names[11] = '{"none", "invalid_queue", "zero_length", "oversize", "color",
                              "queue_disabled", "queue_static", "queue_dynamic", "sub_static",
                              "pool", "no_descriptor"};

  task automatic wait_until(longint cycle_point);
    while (now() < cycle_point) @(posedge clk);
  endtask

  // Every counter of every touched node against the model, and against the
  // counts kept from the ports where no clear has taken part of them. The
  // nodes that invalid queue numbers wrap to, and a few untouched ones, are
  // read as well, to catch a count on the wrong node.
  task automatic counter_sweep();
    bit         queues[int];
    int         subs[int];
    int         resp;
    int         compared = 0;
    int         uncleared = 0;
    stat_pair_t value;
    queues = touched_queue;
    foreach (alias_queue[queue]) queues[queue] = 1'b1;
    repeat (16) queues[$urandom_range(NUM_QUEUES - 1)] = 1'b1;
    foreach (queues[queue]) subs[queue / QUEUES_PER_SUBSCRIBER] = 1;
    for (int t = 0; t < 4; t++) begin
      int nodes[$];
      if (t % 2) foreach (subs[s]) nodes.push_back(s);
      else foreach (queues[queue]) nodes.push_back(queue);
      foreach (nodes[i]) begin
        longint unsigned packets = etm_model_counter(t, nodes[i], 0);
        longint unsigned bytes = etm_model_counter(t, nodes[i], 1);
        stat_command(stat_table(t), nodes[i], 1'b0, 1'b0, resp, value);
        expect_true(etm_model_counter_known(t, nodes[i]),
                    $sformatf("table %0d node %0d: the model lost track of the counter",
                              stat_table(t), nodes[i]));
        expect_true(resp == 0 && value.packets == packets && value.bytes == bytes,
                    $sformatf("table %0d node %0d: read %0d packets %0d bytes, model %0d and %0d",
                              stat_table(t), nodes[i], value.packets, value.bytes, packets, bytes));
        compared++;
        if (!clear_starts.exists(clear_key(stat_table(t), nodes[i]))) begin
          stat_pair_t seen = '{0, 0};
          if (stat_seen[t].exists(nodes[i])) seen = stat_seen[t][nodes[i]];
          expect_true(value.packets == seen.packets && value.bytes == seen.bytes,
                      $sformatf("table %0d node %0d: read %0d packets %0d bytes, ports %0d and %0d",
                                stat_table(t), nodes[i], value.packets, value.bytes, seen.packets,
                                seen.bytes));
          uncleared++;
        end
      end
    end
    $display("counter sweep: %0d entries of %0d queues and %0d subscribers, %0d never cleared",
             compared, queues.num(), subs.num(), uncleared);
  endtask

  function automatic void drop_figure(string name, int skip_invalid);
    string text = "";
    for (int reason = 1; reason <= 10; reason++)
      text = {text, $sformatf(" %s=%0d", reason_names[reason], etm_model_drops(reason))};
    $display("FIGURE %s%s priority_pool=%0d priority_no_descriptor=%0d", name, text,
             etm_model_drops_priority(9), etm_model_drops_priority(10));
    for (int reason = 1; reason <= 10; reason++)
      if (!(skip_invalid && reason == 1))
        expect_true(etm_model_drops(reason) > 0,
                    $sformatf("no drop for reason %0d (%s)", reason, reason_names[reason]));
  endfunction

  // Background reads, three in four with clear, of the nodes that traffic
  // is updating. A drop table read takes the queue of the latest enqueue, a
  // sent table read the queue presented on the dequeue stream.
  bit          clear_loop_on = 1'b0;
  int          last_enqueue_queue = -1;

  always @(posedge clk)
    if (!in_reset && enq_tvalid && enq_tready && enq_tdata[47:32] < NUM_QUEUES)
      last_enqueue_queue = int'(enq_tdata[47:32]);

  task automatic clear_loop(int min_gap, int max_gap);
    stat_pair_t value;
    int         resp;
    while (clear_loop_on) begin
      int kind = $urandom_range(1);
      int level = $urandom_range(1);
      int queue = -1;
      wait_cycles($urandom_range(max_gap, min_gap));
      if (!clear_loop_on) break;
      if (kind == KIND_DROP) queue = last_enqueue_queue;
      else if (deq_tvalid) queue = int'(deq_tdata[47:32]);
      else queue = last_event_queue[KIND_RELEASE];
      if (queue < 0 || queue >= NUM_QUEUES) continue;
      stat_command(stat_table(2 * kind + level), level ? queue / QUEUES_PER_SUBSCRIBER : queue,
                   $urandom_range(3) != 0, 1'b0, resp, value);
      expect_true(resp == 0, $sformatf("counter read of table %0d answered %0d",
                                       stat_table(2 * kind + level), resp));
    end
  endtask

  // ==========================================================================
  // Read-and-clear at every offset from a release or drop of the node
  // ==========================================================================
  int clear_command_lead = 2;
  int clear_event_lead[2] = '{3, 3};

  // One release held on the dequeue stream, or one drop, placed at an
  // offset from the TBL_CMD handshake of a read-and-clear of its queue or
  // subscriber. The leads are learnt from the handshakes seen.
  task automatic clear_attempt(int kind, int level, int queue, int offset);
    int     table_id = counter_table(kind, level);
    int     index = level ? queue / QUEUES_PER_SUBSCRIBER : queue;
    int     resp;
    int     word;
    int     waited = 0;
    longint base;
    longint command_call;
    longint event_call;
    longint previous = last_event_time[kind];

    if (kind == KIND_RELEASE && !(deq_tvalid && deq_tdata[47:32] == queue)) begin
      enqueue(queue, $urandom_range(64, 1500));
      while (!(deq_tvalid && deq_tdata[47:32] == queue)) begin
        @(posedge clk);
        if (++waited > 5000) begin
          expect_true(0, $sformatf("no descriptor of queue %0d presented", queue));
          return;
        end
      end
    end
    table_cmd_id = table_id;
    table_cmd_write = 0;
    table_cmd_index = index;
    stat_axil_write(REG_TBL_INDEX, index, resp);
    base = now() + 24;
    command_call = base - clear_command_lead;
    event_call = base + offset - clear_event_lead[kind];
    fork
      begin
        wait_until(command_call);
        stat_axil_write(REG_TBL_CMD, table_id | 32'h200, resp);
        expect_true(resp == 0, $sformatf("read-and-clear of table %0d answered %0d", table_id, resp));
      end
      begin
        wait_until(event_call);
        @(negedge clk);
        if (kind == KIND_RELEASE) begin
          deq_ready_pct = 100;
          @(negedge clk);
          deq_ready_pct = 0;
        end else begin
          enqueue(queue, $urandom_range(1, 9216), 3);
        end
      end
    join
    for (int i = 0; i < 4; i++) stat_axil_read(REG_TBL_DATA0 + 4 * i, word);

    // Leads for the next attempt
    waited = 0;
    while (last_event_time[kind] == previous && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (last_event_time[kind] == previous) begin
      expect_true(0, $sformatf("the placed %s on queue %0d was not seen",
                               kind == KIND_DROP ? "drop" : "release", queue));
      return;
    end
    wait_cycles(12);
    clear_command_lead = int'(clear_start - command_call);
    clear_event_lead[kind] = int'(last_event_time[kind] - event_call);
  endtask

  // Isolated events at every offset, then a busy node with a release and a
  // drop on most slots, cleared at random points
  task automatic test_clear_offsets();
    int         queue = qid(NUM_SUBSCRIBERS / 2 + 1, NORMAL_CLASS);
    int         sibling = qid(NUM_SUBSCRIBERS / 2 + 1, NORMAL_CLASS + 1);
    int         last = CLEAR_LAST;
    int         resp;
    stat_pair_t value;
    start();
    set_port(0, PORT_RATE_MAX, 1 << 20);
    set_enable(1'b1);
    enq_valid_pct = 100;
    free_ready_pct = 100;
    deq_ready_pct = 0;
    last_event_time = '{-1, -1};

    // Placed events, queue and subscriber tables
    for (int kind = 0; kind < 2; kind++) begin
      for (int level = 0; level < 2; level++) begin
        for (int offset = CLEAR_FIRST; offset <= last; offset++) begin
          int nudge[6] = '{0, 1, -1, 2, -2, 0};
          for (int attempt = 0; attempt < 6; attempt++) begin
            if (clear_hits[kind][level][offset-CLEAR_FIRST] > 0) break;
            clear_attempt(kind, level, queue, offset + nudge[attempt]);
          end
        end
      end
    end
    deq_ready_pct = 100;
    quiet();
    clear_summary();
    figure("clear_offsets_missing_placed", real'(clear_missing_count()), "offsets", 0.0, 1'b0);
    clear_hits = '{default: 0};
    clear_count = 0;

    // Busy node: two queues of the subscriber released at line rate in
    // turn, with drops in between
    set_enable(1'b0);
    for (int i = 0; i < 400; i++) enqueue(i % 2 ? sibling : queue, $urandom_range(64, 256));
    wait_enqueued();
    set_enable(1'b1);
    clear_loop_on = 1'b1;
    fork
      begin
        for (int i = 0; i < 8000 && (i % 500 != 0 || clear_missing_count() > 0); i++) begin
          enqueue(queue, $urandom_range(40, 256), $urandom_range(1) ? 0 : 3);
          if (i % 3 == 0) enqueue(sibling, $urandom_range(40, 256), i % 6 ? 0 : 3);
          if (enq_fifo.size() > 8) wait_cycles(8);
        end
        wait_enqueued();
        clear_loop_on = 1'b0;
      end
      clear_loop(6, 40);
    join
    quiet();

    // Every offset of both kinds and levels, then every count exact
    clear_summary();
    figure("clear_offsets_missing_busy", real'(clear_missing_count()), "offsets", 0.0, 1'b0);
    counter_sweep();
    stat_command(TBL_QUEUE_STATS, queue, 1'b1, 1'b0, resp, value);
    stat_command(TBL_QUEUE_STATS, queue, 1'b0, 1'b0, resp, value);
    expect_true(resp == 0 && value.packets == 0 && value.bytes == 0,
                "counter not zero after read-and-clear");

    // Reset under traffic on the node. The clear issued right after it waits
    // for initialization and must find zero, as must every node after it.
    for (int i = 0; i < 200; i++) enqueue(queue, $urandom_range(40, 256), $urandom_range(1) ? 0 : 3);
    wait_cycles(150);
    apply_reset();
    stat_command(TBL_SUB_DROPS, queue / QUEUES_PER_SUBSCRIBER, 1'b1, 1'b0, resp, value);
    expect_true(resp == 0 && value.packets == 0 && value.bytes == 0,
                "counter not zero after initialization");
    wait_init();
    counter_sweep();
  endtask

  // ==========================================================================
  // Random traffic with drops of every reason
  // ==========================================================================
  localparam int DROP_SUBS = 24;
  localparam int ROLE_OPEN = 0;
  localparam int ROLE_PRIO = 1;
  localparam int ROLE_SLOW = 2;
  localparam int ROLE_SUB_LIMIT = 3;
  localparam int POOL_TEST = 512;
  localparam int RESERVE_TEST = 128;

  int drop_subs[$];
  int drop_role[int];
  int normal_queues[$];
  int prio_queues[$];
  int slow_queues[$];
  int disabled_queues[$];

  function automatic int log2_descriptors();
    return $clog2(NUM_DESCRIPTORS);
  endfunction

  // Subscribers spread over the build, the last one included. Slow ones
  // are shaped far below their arrivals, so their queues fill to the
  // static and dynamic maxima.
  task automatic drop_config();
    int step = NUM_SUBSCRIBERS / DROP_SUBS;
    // A quantum of 4,096 bytes, so that few decisions are spent on
    // deficits when the full store drains
    for (int p = 0; p < 4; p++) set_port(p, PORT_RATE_MAX, 1 << 20, 20, 4096);
    for (int g = 0; g < 4; g++) set_group(g, g);
    for (int k = 0; k < DROP_SUBS; k++) begin
      int s = k == DROP_SUBS - 1 ? NUM_SUBSCRIBERS - 1 : k * step + k % 3;
      int role = k % 4;
      int group = (k / 4) % 4;
      drop_subs.push_back(s);
      drop_role[s] = role;
      case (role)
        ROLE_PRIO: set_sub(s, group, 1);
        ROLE_SLOW: set_sub(s, group, 0, 0, rate(gbps(0.05)), 0, burst(1024), burst(1024));
        ROLE_SUB_LIMIT:
        set_sub(s, group, 0, 0, rate(gbps(0.05)), 0, burst(1024), burst(1024), 1, 6);
        default: set_sub(s, group);
      endcase
      for (int c = 0; c < QUEUES_PER_SUBSCRIBER; c++) begin
        int queue = qid(s, c);
        if ((k == 4 || k == 8) && c == QUEUES_PER_SUBSCRIBER - 1) begin
          set_queue(queue, .enable(0));
          disabled_queues.push_back(queue);
        end else if (role == ROLE_SLOW || role == ROLE_SUB_LIMIT) begin
          if (role == ROLE_SLOW && k % 8 == 2 && c == NORMAL_CLASS) set_queue(queue, .static_max(4));
          if (c == NORMAL_CLASS || c == NORMAL_CLASS + 1) slow_queues.push_back(queue);
        end else if (role == ROLE_PRIO && c == 0) begin
          prio_queues.push_back(queue);
        end else begin
          normal_queues.push_back(queue);
        end
      end
    end
  endtask

  function automatic int random_color();
    int pick = $urandom_range(99);
    return pick < 50 ? 0 : (pick < 75 ? 1 : 2);
  endfunction

  task automatic drop_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int pick = $urandom_range(99);
      int length = $urandom_range(40, 1500);
      if (pick < 2 && NUM_QUEUES < 65536)
        enqueue(NUM_QUEUES + $urandom_range(65535 - NUM_QUEUES < 100 ? 65535 - NUM_QUEUES : 100), 64);
      else if (pick < 4) enqueue(normal_queues[$urandom_range(normal_queues.size() - 1)], 0);
      else if (pick < 6)
        enqueue(normal_queues[$urandom_range(normal_queues.size() - 1)], $urandom_range(9217, 16383));
      else if (pick < 8) enqueue(prio_queues[$urandom_range(prio_queues.size() - 1)], length, 3);
      else if (pick < 12) enqueue(disabled_queues[$urandom_range(disabled_queues.size() - 1)], length);
      else if (pick < 40)
        enqueue(slow_queues[$urandom_range(slow_queues.size() - 1)], $urandom_range(40, 200),
                random_color());
      else if (pick < 55) enqueue(prio_queues[$urandom_range(prio_queues.size() - 1)], length);
      else enqueue(normal_queues[$urandom_range(normal_queues.size() - 1)], length,
                   $urandom_range(9) == 0 ? random_color() : 0);
      if (enq_fifo.size() > 32) wait_cycles(32);
    end
    wait_enqueued();
  endtask

  task automatic with_clears(int min_gap, int max_gap, int count, int kind);
    clear_loop_on = 1'b1;
    fork
      begin
        case (kind)
          0: drop_traffic(count);
          1: begin
            for (int i = 0; i < count; i++) begin
              enqueue(normal_queues[i % normal_queues.size()], $urandom_range(40, 1500));
              if (enq_fifo.size() > 32) wait_cycles(32);
            end
            wait_enqueued(4 * count + 10000);
          end
          default: begin
            for (int i = 0; i < count; i++) begin
              enqueue(prio_queues[i % prio_queues.size()], $urandom_range(40, 1500));
              if (i % 2) enqueue(normal_queues[i % normal_queues.size()], $urandom_range(40, 1500));
              if (enq_fifo.size() > 32) wait_cycles(32);
            end
            wait_enqueued();
          end
        endcase
        wait_cycles(64);
        clear_loop_on = 1'b0;
      end
      clear_loop(min_gap, max_gap);
    join
  endtask

  task automatic drain_with_clears();
    clear_loop_on = 1'b1;
    fork
      begin
        quiet();
        clear_loop_on = 1'b0;
      end
      clear_loop(10, 60);
    join
  endtask

  task automatic test_drops();
    int log_d = log2_descriptors();
    int pool_before;
    int prio_dropped;
    start();
    last_event_time = '{-1, -1};
    drop_config();
    wr(REG_DYN_SHIFT, (log_d - 7) | ((log_d - 5) << 4) | ((log_d - 3) << 8));
    set_enable(1'b1);
    enq_valid_pct = 90;
    deq_ready_pct = 80;
    free_ready_pct = 70;

    // Mixed traffic: every check of admission short of the pool
    with_clears(10, 120, packets(1500), 0);
    foreach (drop_subs[k])
      if (drop_role[drop_subs[k]] >= ROLE_SLOW)
        set_sub(drop_subs[k], (k / 4) % 4, 0, 0, 16'hFFFF, 0, 12'hFFF, 12'hFFF, 1,
                drop_role[drop_subs[k]] == ROLE_SUB_LIMIT ? 6 : NUM_DESCRIPTORS);
    deq_ready_pct = 100;
    free_ready_pct = 100;
    drain_with_clears();

    // Shared pool: normal traffic stops at the reserve, priority goes on
    set_enable(1'b0);
    wr(REG_DYN_SHIFT, 0);
    wr(REG_POOL_SIZE, POOL_TEST);
    wr(REG_PRIO_RESERVE, RESERVE_TEST);
    free_ready_pct = 70;
    pool_before = etm_model_drops(9);
    with_clears(20, 200, POOL_TEST - RESERVE_TEST + 40, 1);
    expect_true(etm_model_drops(9) > pool_before, "normal traffic was not held at the reserve");
    prio_dropped = 0;
    for (int reason = 1; reason <= 10; reason++) prio_dropped -= etm_model_drops_priority(reason);
    with_clears(20, 200, RESERVE_TEST + 32, 2);
    for (int reason = 1; reason <= 10; reason++) prio_dropped += etm_model_drops_priority(reason);
    expect_true(prio_dropped < RESERVE_TEST + 32, "no priority descriptor took the reserve");
    $display("priority descriptors at the reserve: %0d sent, %0d dropped", RESERVE_TEST + 32,
             prio_dropped);
    set_enable(1'b1);
    drain_with_clears();

    // Descriptor store exhausted under a pool that would allow more
    set_enable(1'b0);
    wr(REG_POOL_SIZE, 17'h1FFFF);
    enq_valid_pct = 100;
    free_ready_pct = 100;
    with_clears(100, 2000, NUM_DESCRIPTORS + 48, 1);
    with_clears(20, 200, 48, 2);
    expect_true(etm_model_drops_priority(10) > 0, "no priority descriptor met an empty store");
    if (NUM_DESCRIPTORS <= 16384) begin
      set_enable(1'b1);
      drain_with_clears();
    end else begin
      // The full store is left standing: draining it would take the run
      // past its time, and the counters hold still with decisions stopped.
      wait_cycles(200);
    end
    wr(REG_POOL_SIZE, NUM_DESCRIPTORS);
    set_enable(1'b0);
    wait_cycles(200);

    drop_figure("drop_reasons", NUM_QUEUES >= 65536);
    counter_sweep();
    clear_summary();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic run_sts_test(string name);
    if (!$value$plusargs("PACKETS=%d", packets_option)) packets_option = 0;
    case (name)
      "sts_drops": test_drops();
      "sts_clear_offsets": test_clear_offsets();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
