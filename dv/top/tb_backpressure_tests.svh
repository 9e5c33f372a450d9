// ============================================================================
// tb_backpressure_tests.svh : dequeue handshakes under per-port backpressure
// ============================================================================

  // ==========================================================================
  // Per-port TREADY patterns
  // ==========================================================================
  localparam int BP_MANUAL = 0;
  localparam int BP_HOLD = 1;
  localparam int BP_ALTERNATE = 2;
  localparam int BP_RANDOM = 3;
  localparam int BP_TOGETHER = 4;

  localparam int BP_OFFSET_FIRST = -4;
  localparam int BP_OFFSET_LAST = 8;
  localparam int BP_OFFSETS = BP_OFFSET_LAST - BP_OFFSET_FIRST + 1;
  localparam int BP_SUBS = 16;
  localparam int BP_GROUPS = 8;
  localparam int BP_NO_GAP = 1 << 30;

  int          bp_pattern = BP_MANUAL;
  int          bp_hold_left[4] = '{0, 0, 0, 0};
  logic [3:0]  bp_ready_bits = 4'b0;

  always @(posedge clk) begin
    if (!in_reset && deq_port_gate) begin
      case (bp_pattern)
        BP_HOLD: begin
          for (int p = 0; p < 4; p++) begin
            if (bp_hold_left[p] > 0) begin
              bp_hold_left[p]--;
            end else begin
              bp_ready_bits[p] = !bp_ready_bits[p];
              bp_hold_left[p] = bp_ready_bits[p] ? $urandom_range(1, 12) : $urandom_range(5, 150);
            end
          end
          deq_port_ready <= bp_ready_bits;
        end
        BP_ALTERNATE: begin
          // Port p toggles every p + 1 cycles
          for (int p = 0; p < 4; p++) bp_ready_bits[p] = ((now() / (p + 1)) + p) % 2;
          deq_port_ready <= bp_ready_bits;
        end
        BP_RANDOM: deq_port_ready <= 4'($urandom_range(15));
        BP_TOGETHER: begin
          if (bp_hold_left[0] > 0) begin
            bp_hold_left[0]--;
          end else begin
            bp_ready_bits = bp_ready_bits == 4'hF ? 4'h0 : 4'hF;
            bp_hold_left[0] = bp_ready_bits[0] ? $urandom_range(2, 30) : $urandom_range(20, 200);
          end
          deq_port_ready <= bp_ready_bits;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Handshake recorder
  // ==========================================================================
  bit          bp_recording = 1'b0;
  longint      bp_times[$];
  int          bp_queues[$];
  longint      bp_last_port[4];
  longint      bp_last_any;
  int          bp_last_any_port;
  longint      bp_last_queue[int];
  longint      bp_last_sub[int];
  longint      bp_gap_port_min;
  longint      bp_gap_any_min;
  longint      bp_consecutive_port;
  longint      bp_consecutive_other;
  longint      bp_consecutive_queue;
  longint      bp_consecutive_sub;
  longint      bp_last_present;
  bit          bp_prev_valid = 1'b0;
  bit          bp_prev_ready = 1'b0;

  task automatic bp_recorder_clear();
    bp_times.delete();
    bp_queues.delete();
    bp_last_queue.delete();
    bp_last_sub.delete();
    foreach (bp_last_port[p]) bp_last_port[p] = -BP_NO_GAP;
    bp_last_any = -BP_NO_GAP;
    bp_last_any_port = -1;
    bp_gap_port_min = BP_NO_GAP;
    bp_gap_any_min = BP_NO_GAP;
    bp_consecutive_port = 0;
    bp_consecutive_other = 0;
    bp_consecutive_queue = 0;
    bp_consecutive_sub = 0;
    bp_last_present = -BP_NO_GAP;
  endtask

  always @(posedge clk) begin
    longint t;
    int     port;
    int     queue;
    int     sub;
    if (in_reset || !model_live || !bp_recording) begin
      bp_prev_valid = 1'b0;
      bp_prev_ready = 1'b0;
    end else begin
      t = now();

      // A descriptor is presented at most every two cycles
      if (deq_tvalid && (!bp_prev_valid || bp_prev_ready)) begin
        tb_checks++;
        if (t - bp_last_present < 2) begin
          tb_errors++;
          $error("descriptor presented in cycle %0d, %0d cycles after the previous one", t,
                 t - bp_last_present);
        end
        bp_last_present = t;
      end

      if (deq_tvalid && deq_tready) begin
        port = int'(deq_tdest);
        queue = int'(deq_tdata[47:32]);
        sub = queue / QUEUES_PER_SUBSCRIBER;
        // The token engine and the statistics unit take at most one release
        // per slot (Electra-TM Architecture, sections 6 and 11), so two
        // handshakes in consecutive cycles would be beyond their design.
        tb_checks++;
        if (t - bp_last_any < 2) begin
          tb_errors++;
          $error("handshakes in cycles %0d (port %0d) and %0d (port %0d)", bp_last_any,
                 bp_last_any_port, t, port);
        end
        if (t - bp_last_port[port] < bp_gap_port_min) bp_gap_port_min = t - bp_last_port[port];
        if (t - bp_last_any < bp_gap_any_min) bp_gap_any_min = t - bp_last_any;
        if (t - bp_last_any == 1) begin
          if (bp_last_any_port == port) bp_consecutive_port++;
          else bp_consecutive_other++;
        end
        if (bp_last_queue.exists(queue) && t - bp_last_queue[queue] == 1) bp_consecutive_queue++;
        if (bp_last_sub.exists(sub) && t - bp_last_sub[sub] == 1) bp_consecutive_sub++;
        bp_last_port[port] = t;
        bp_last_any = t;
        bp_last_any_port = port;
        bp_last_queue[queue] = t;
        bp_last_sub[sub] = t;
        bp_times.push_back(t);
        bp_queues.push_back(queue);
      end
      bp_prev_valid = deq_tvalid;
      bp_prev_ready = deq_tready;
    end
  end

  // ==========================================================================
  // Counter commands and sums
  // ==========================================================================
  stat_pair_t  bp_cleared[4][int];
  int          bp_clears = 0;
  int          bp_cmd_latency = 1;

  function automatic int bp_node(int table_index, int queue);
    return table_index % 2 ? queue / QUEUES_PER_SUBSCRIBER : queue;
  endfunction

  function automatic void bp_add_cleared(int table_index, int node, stat_pair_t value);
    stat_pair_t sum = '{0, 0};
    if (bp_cleared[table_index].exists(node)) sum = bp_cleared[table_index][node];
    sum.packets += value.packets;
    sum.bytes += value.bytes;
    bp_cleared[table_index][node] = sum;
    bp_clears++;
  endfunction

  // Read-and-clear at no particular time
  task automatic bp_clear(int table_index, int node);
    stat_pair_t value;
    int         resp;
    stat_command(stat_table(table_index), node, 1'b1, 1'b0, resp, value);
    expect_true(resp == 0, $sformatf("clear of table %0d node %0d answered %0d",
                                     stat_table(table_index), node, resp));
    bp_add_cleared(table_index, node, value);
  endtask

  // AXI4-Lite write offered from a chosen cycle, with every ready held high.
  // The port gate is opened in release_cycle and a dropped descriptor is
  // offered shortly before it, so that both meet the command at a known
  // offset. The task returns after the response and the release.
  task automatic bp_timed_write(int addr, int data, longint offer_cycle, longint release_cycle,
                                int drop_queue, output longint accepted, output int resp);
    int  cycles = 0;
    bit  offered = 1'b0;
    bit  aw_done = 1'b0;
    bit  w_done = 1'b0;
    bit  answered = 1'b0;
    accepted = -1;
    forever begin
      @(posedge clk);
      if (offered) begin
        if (awvalid && awready) begin
          awvalid <= 1'b0;
          aw_done = 1'b1;
        end
        if (wvalid && wready) begin
          wvalid <= 1'b0;
          w_done = 1'b1;
        end
        if (aw_done && w_done && accepted < 0) begin
          accepted = now();
          etm_model_reg_accept(addr, data, 4'hF, accepted);
        end
        if (bvalid && bready && !answered) begin
          resp = int'(bresp);
          answered = 1'b1;
          bready <= 1'b0;
        end
      end
      if (answered && (release_cycle < 0 || now() >= release_cycle)) break;

      if (now() + 1 == offer_cycle) begin
        awvalid <= 1'b1;
        awaddr <= addr[15:0];
        wvalid <= 1'b1;
        wdata <= data;
        wstrb <= 4'hF;
        bready <= 1'b1;
        offered = 1'b1;
      end
      if (now() + 1 == release_cycle) deq_port_ready <= 4'hF;
      if (drop_queue >= 0 && now() + 3 == release_cycle) enqueue(drop_queue, 64, 3);
      if (++cycles > AXI_TIMEOUT) $fatal(1, "write to 0x%04x got no response", addr);
    end
    note(etm_model_reg_write(addr, data, 4'hF, resp, accepted, now()),
         $sformatf("write of 0x%08x to 0x%04x", data, addr));
  endtask

  // ==========================================================================
  // Configuration and traffic
  // ==========================================================================
  function automatic bit bp_prio(int sub);
    return sub % 5 == 0;
  endfunction

  // Most nodes have a finite rate and the largest burst, so that every debit
  // stays in the bucket and a lost or doubled update shows in its value.
  task automatic bp_configure();
    for (int p = 0; p < 4; p++) set_port(p, .rate(16'h1F40), .quantum(256));
    for (int g = 0; g < BP_GROUPS; g++)
      set_group(g, g % 4, g < 4 ? rate(gbps(40.0)) : 16'hFFFF, g % 2 ? rate(gbps(4.0)) : 0,
                12'hFFF, 12'hFFF, 1 + g % 3);
    for (int s = 0; s < BP_SUBS; s++) begin
      int peak = s % 3 == 0 ? rate(gbps(12.0)) : (s % 3 == 1 ? rate(gbps(3.0)) : 16'hFFFF);
      int peak_burst = s % 3 == 1 ? burst(16384) : 12'hFFF;
      int committed = s % 4 == 1 ? rate(gbps(1.0)) : 0;
      int committed_burst = s % 4 == 1 ? burst(8192) : 12'hFFF;
      set_sub(s, s % BP_GROUPS, bp_prio(s), (s % 5) - 2, peak, committed, peak_burst,
              committed_burst, 1 + s % 4);
      set_queue(qid(s, 1), rate(gbps(6.0)), 0, 12'hFFF, 12'hFFF, 2);
      set_queue(qid(s, 2), 16'hFFFF, s % 2 ? rate(gbps(0.5)) : 0, 12'hFFF, burst(4096), 1);
    end
  endtask

  task automatic bp_add_feeds();
    for (int s = 0; s < BP_SUBS; s++) begin
      add_feed(qid(s, 1), 6, 64, 200);
      add_feed(qid(s, 2), 4, 64, 1500);
      if (bp_prio(s)) add_feed(qid(s, 0), 2, 64, 128);
    end
  endtask

  // Every kind of drop on the fed queues
  task automatic bp_drops(int count);
    for (int i = 0; i < count; i++) begin
      int queue = qid($urandom_range(BP_SUBS - 1), $urandom_range(2));
      case ($urandom_range(2))
        0: enqueue(queue, 64, 3);
        1: enqueue(queue, 0);
        default: enqueue(queue, 9217 + $urandom_range(5000));
      endcase
    end
  endtask

  // ==========================================================================
  // Patterns under full traffic
  // ==========================================================================
  task automatic bp_run_pattern(int pattern, int cycles, string name);
    longint first = bp_times.size();
    longint stop = now() + cycles;
    bp_hold_left = '{0, 0, 0, 0};
    bp_pattern = pattern;
    while (now() < stop) begin
      wait_cycles($urandom_range(20, 160));
      if ($urandom_range(3) == 0) bp_drops(2);
      begin
        int table_index = $urandom_range(3);
        int queue = qid($urandom_range(BP_SUBS - 1), $urandom_range(2));
        bp_clear(table_index, bp_node(table_index, queue));
      end
    end
    $display("pattern %s: %0d handshakes in %0d cycles", name, bp_times.size() - first, cycles);
    expect_true(bp_times.size() > first, $sformatf("no handshake under pattern %s", name));
  endtask

  // ==========================================================================
  // Read-and-clear at a chosen offset from a close pair of one node
  // ==========================================================================
  // The node's descriptors wait behind a closed gate, so the first is
  // presented and the rest are staged. The gate opens offset cycles before
  // the command's handshake, which is estimated from the last command.
  bit          bp_offset_hit[4][BP_OFFSETS];
  longint      bp_pair_gap_min = BP_NO_GAP;
  int          bp_pairs = 0;
  int          bp_pairs_consecutive = 0;

  task automatic bp_directed(int table_index, int sub, int offset);
    int         queues[$];
    int         node;
    int         resp;
    int         words[4];
    int         waited = 0;
    int         first;
    longint     offer;
    longint     release_at;
    longint     accepted;
    longint     pair_first;
    longint     pair_second;
    stat_pair_t value;

    queues.push_back(qid(sub, 1));
    if (table_index % 2) queues.push_back(qid(sub, 2));
    node = bp_node(table_index, queues[0]);
    bp_pattern = BP_MANUAL;
    deq_port_ready <= 4'h0;
    for (int i = 0; i < 6; i++) enqueue(queues[i % queues.size()], $urandom_range(64, 200));
    wait_enqueued();
    while (!deq_tvalid && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(deq_tvalid, $sformatf("nothing presented for subscriber %0d", sub));
    wait_cycles(48);

    table_cmd_id = stat_table(table_index);
    table_cmd_write = 0;
    table_cmd_index = node;
    offer = now() + 2;
    bp_timed_write(REG_TBL_INDEX, node, offer, -1, -1, accepted, resp);
    first = bp_times.size();
    offer = now() + 4 + BP_OFFSET_LAST;
    release_at = offer + bp_cmd_latency - offset;
    bp_timed_write(REG_TBL_CMD, stat_table(table_index) | (1 << 9), offer, release_at,
                   table_index >= 2 ? queues[0] : -1, accepted, resp);
    expect_true(resp == 0, $sformatf("clear of table %0d node %0d answered %0d",
                                     stat_table(table_index), node, resp));
    bp_cmd_latency = int'(accepted - offer);
    for (int i = 0; i < 4; i++) stat_axil_read(REG_TBL_DATA0 + 4 * i, words[i]);
    value.packets = {words[1], words[0]};
    value.bytes = {words[3], words[2]};
    bp_add_cleared(table_index, node, value);

    // The pair is the first two handshakes from the gate opening
    wait_drained();
    expect_true(bp_times.size() >= first + 2 && bp_times[first] == release_at,
                $sformatf("no handshake in cycle %0d when the gate opened", release_at));
    if (bp_times.size() < first + 2) return;
    pair_first = bp_times[first];
    pair_second = bp_times[first + 1];
    expect_true(bp_node(table_index, bp_queues[first]) == node &&
                bp_node(table_index, bp_queues[first + 1]) == node,
                $sformatf("pair of cycles %0d and %0d not of node %0d", pair_first, pair_second,
                          node));
    $display("clear of table %0d node %0d: offset %0d asked, %0d seen, pair %0d and %0d, taken %0d",
             stat_table(table_index), node, offset, accepted - pair_first, pair_first, pair_second,
             accepted);
    bp_pairs++;
    if (pair_second - pair_first == 1) bp_pairs_consecutive++;
    if (pair_second - pair_first < bp_pair_gap_min) bp_pair_gap_min = pair_second - pair_first;
    if (accepted - pair_first >= BP_OFFSET_FIRST && accepted - pair_first <= BP_OFFSET_LAST)
      bp_offset_hit[table_index][accepted - pair_first - BP_OFFSET_FIRST] = 1'b1;
  endtask

  // ==========================================================================
  // Final reads against the model
  // ==========================================================================
  // The returned values of every clear plus a final read make the model's
  // total of the node, and the total seen at the ports.
  task automatic bp_final_counter(int table_index, int node, inout longint packets);
    stat_pair_t value;
    stat_pair_t cleared = '{0, 0};
    stat_pair_t seen = '{0, 0};
    longint     model_packets = etm_model_counter_total(table_index, node, 0);
    longint     model_bytes = etm_model_counter_total(table_index, node, 1);
    int         resp;
    stat_command(stat_table(table_index), node, 1'b0, 1'b0, resp, value);
    if (bp_cleared[table_index].exists(node)) cleared = bp_cleared[table_index][node];
    if (stat_seen[table_index].exists(node)) seen = stat_seen[table_index][node];
    expect_true(resp == 0, $sformatf("read of table %0d node %0d answered %0d",
                                     stat_table(table_index), node, resp));
    expect_true(value.packets + cleared.packets == model_packets &&
                value.bytes + cleared.bytes == model_bytes,
                $sformatf("table %0d node %0d: read %0d/%0d plus cleared %0d/%0d, model %0d/%0d",
                          stat_table(table_index), node, value.packets, value.bytes,
                          cleared.packets, cleared.bytes, model_packets, model_bytes));
    expect_true(seen.packets == model_packets && seen.bytes == model_bytes,
                $sformatf("table %0d node %0d: ports saw %0d/%0d, model %0d/%0d",
                          stat_table(table_index), node, seen.packets, seen.bytes,
                          model_packets, model_bytes));
    packets += model_packets;
  endtask

  task automatic bp_final_bucket(int level, int index);
    logic [127:0] entry;
    longint       peak = etm_model_bucket(level, index, 0);
    longint       committed = etm_model_bucket(level, index, 1);
    table_read(TBL_QUEUE_BUCKET + level, index, entry);
    expect_true(entry[TE_BP_LSB+:32] == 32'(peak >>> 8) && entry[TE_BPFRAC_LSB+:8] == 8'(peak),
                $sformatf("level %0d node %0d peak bucket %0d+%0d/256, model %0d+%0d/256", level,
                          index, $signed(entry[TE_BP_LSB+:32]), entry[TE_BPFRAC_LSB+:8],
                          peak >>> 8, peak & 255));
    expect_true(entry[TE_BC_LSB+:32] == 32'(committed >>> 8) &&
                entry[TE_BCFRAC_LSB+:8] == 8'(committed),
                $sformatf("level %0d node %0d committed bucket %0d+%0d/256, model %0d+%0d/256",
                          level, index, $signed(entry[TE_BC_LSB+:32]), entry[TE_BCFRAC_LSB+:8],
                          committed >>> 8, committed & 255));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  task automatic test_deq_backpressure();
    int     cycles = packets(6000);
    int     directed_subs[$];
    longint totals[4] = '{0, 0, 0, 0};

    start();
    foreach (bp_cleared[i]) bp_cleared[i].delete();
    bp_recorder_clear();
    bp_configure();
    deq_port_gate = 1'b1;
    deq_port_ready <= 4'h0;
    bp_recording = 1'b1;
    set_enable(1'b1);
    free_ready_pct = 80;

    // Patterns with the fed queues backlogged on every port
    bp_add_feeds();
    feeding = 1'b1;
    bp_run_pattern(BP_HOLD, cycles, "hold");
    bp_run_pattern(BP_ALTERNATE, cycles, "alternate");
    bp_run_pattern(BP_RANDOM, cycles, "random");
    bp_run_pattern(BP_TOGETHER, cycles, "together");
    bp_pattern = BP_MANUAL;
    deq_port_ready <= 4'hF;
    free_ready_pct = 100;
    quiet();

    // Every table at every offset, on nodes of every port that never park
    for (int s = 0; s < BP_SUBS; s++)
      if (s % 3 != 1) directed_subs.push_back(s);
    foreach (bp_offset_hit[t, o]) bp_offset_hit[t][o] = 1'b0;
    for (int t = 0; t < 4; t++)
      for (int o = BP_OFFSET_FIRST; o <= BP_OFFSET_LAST; o++)
        for (int attempt = 0; attempt < 3 && !bp_offset_hit[t][o - BP_OFFSET_FIRST]; attempt++)
          bp_directed(t, directed_subs[(t * BP_OFFSETS + o - BP_OFFSET_FIRST + attempt) %
                                       directed_subs.size()], o);
    foreach (bp_offset_hit[t, o])
      expect_true(bp_offset_hit[t][o], $sformatf("no clear of table %0d at offset %0d",
                                                 stat_table(t), o + BP_OFFSET_FIRST));
    deq_port_ready <= 4'hF;
    quiet();

    // Counters and buckets of every node that carried traffic
    for (int s = 0; s < BP_SUBS; s++) begin
      for (int c = 0; c < 3; c++) begin
        bp_final_counter(0, qid(s, c), totals[0]);
        bp_final_counter(2, qid(s, c), totals[2]);
        bp_final_bucket(LVL_QUEUE, qid(s, c));
      end
      bp_final_counter(1, s, totals[1]);
      bp_final_counter(3, s, totals[3]);
      bp_final_bucket(LVL_SUB, s);
    end
    for (int g = 0; g < BP_GROUPS; g++) bp_final_bucket(LVL_GROUP, g);
    for (int t = 0; t < 4; t++) begin
      $display("table %0d: %0d packets in the model's totals", stat_table(t), totals[t]);
      expect_true(totals[t] > 0, $sformatf("no traffic counted in table %0d", stat_table(t)));
    end

    $display("%0d handshakes, %0d clears, %0d directed pairs (%0d one cycle apart)",
             bp_times.size(), bp_clears, bp_pairs, bp_pairs_consecutive);
    $display("FIGURE deq_handshake_gap_min same_port=%0d any_port=%0d cycles",
             bp_gap_port_min, bp_gap_any_min);
    $display("FIGURE deq_consecutive_handshakes same_port=%0d other_port=%0d same_queue=%0d same_sub=%0d of %0d",
             bp_consecutive_port, bp_consecutive_other, bp_consecutive_queue, bp_consecutive_sub,
             bp_times.size());
    $display("FIGURE deq_directed_pair_gap_min %0d cycles over %0d pairs", bp_pair_gap_min,
             bp_pairs);
    bp_recording = 1'b0;
    deq_port_gate = 1'b0;
  endtask
