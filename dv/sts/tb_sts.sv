// ============================================================================
// tb_sts.sv : statistics unit testbench
// ============================================================================

module tb_sts;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam int NUM_BANKS = 4;
  localparam int BANK_QUEUE_SENT = 0;
  localparam int BANK_QUEUE_DROP = 1;
  localparam int BANK_SUB_SENT = 2;
  localparam int BANK_SUB_DROP = 3;
  localparam longint unsigned CARRY_EDGE = 64'h0000_0000_FFFF_FFFF;
  localparam longint unsigned WRAP_EDGE = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint unsigned packets;
    longint unsigned bytes;
  } counter_t;

  typedef struct {
    int  id;
    int  index;
    bit  clear;
    longint earliest;
  } command_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  deq_rel_valid = 1'b0;
  logic [FET_W-1:0]      deq_rel_data = '0;
  logic                  adm_evt_valid = 1'b0;
  logic [EVT_W-1:0]      adm_evt_data = '0;
  logic [LEN_W-1:0]      adm_drop_len = '0;
  logic                  cfg_tbl_valid = 1'b0;
  logic [TBL_ID_W-1:0]   cfg_tbl_id = '0;
  logic [15:0]           cfg_tbl_index = '0;
  logic                  cfg_tbl_clear = 1'b0;
  wire                   sts_tbl_done;
  wire  [TBL_DATA_W-1:0] sts_tbl_rdata;
  wire                   sts_init_done;

  always #5 clk = ~clk;

  etm_sts u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .deq_rel_valid(deq_rel_valid),
      .deq_rel_data (deq_rel_data),
      .adm_evt_valid(adm_evt_valid),
      .adm_evt_data (adm_evt_data),
      .adm_drop_len (adm_drop_len),
      .cfg_tbl_valid(cfg_tbl_valid),
      .cfg_tbl_id   (cfg_tbl_id),
      .cfg_tbl_index(cfg_tbl_index),
      .cfg_tbl_clear(cfg_tbl_clear),
      .sts_tbl_done (sts_tbl_done),
      .sts_tbl_rdata(sts_tbl_rdata),
      .sts_init_done(sts_init_done)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string       test_name;
  longint      cycle = 0;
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

  // Counter model, one array per bank
  counter_t    model[NUM_BANKS][int];
  bit          touched[NUM_BANKS][int];

  function automatic int sub_of(input int queue);
    return queue / QUEUES_PER_SUBSCRIBER;
  endfunction

  function automatic int bank_of(input int id);
    case (id)
      TBL_QUEUE_STATS: return BANK_QUEUE_SENT;
      TBL_QUEUE_DROPS: return BANK_QUEUE_DROP;
      TBL_SUB_STATS:   return BANK_SUB_SENT;
      default:         return BANK_SUB_DROP;
    endcase
  endfunction

  function automatic void model_add(input int bank, input int node, input int len);
    counter_t value = '{0, 0};
    if (model[bank].exists(node)) value = model[bank][node];
    value.packets += 1;
    value.bytes += longint'(len);
    model[bank][node] = value;
    touched[bank][node] = 1'b1;
  endfunction

  function automatic counter_t model_value(input int bank, input int node);
    counter_t value = '{0, 0};
    if (model[bank].exists(node)) value = model[bank][node];
    return value;
  endfunction

  // ==========================================================================
  // Stimulus knobs
  // ==========================================================================
  int          rel_pct = 0;
  int          drop_pct = 0;
  int          invalid_pct = 5;
  int          node_lo = 0;
  int          node_hi = 0;
  int          len_min = 1;
  int          len_max = 16383;
  int          force_rel[longint];
  int          force_drop[longint];
  command_t    commands[$];
  int          cmd_issued = 0;
  int          cmd_done = 0;

  // Command in flight
  bit          cmd_active = 1'b0;
  bit          cmd_first = 1'b0;
  command_t    cmd_now;
  counter_t    cmd_expect;
  longint      cmd_start;

  function automatic int random_queue();
    return $urandom_range(node_hi, node_lo);
  endfunction

  function automatic logic [FET_W-1:0] release_record(input int queue, input int len);
    logic [FET_W-1:0] record;
    record = FET_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    record[DEC_QUEUE_LSB+:QUEUE_W] = QUEUE_W'(queue);
    record[DEC_SUB_LSB+:SUB_W] = SUB_W'(sub_of(queue));
    record[DEC_LEN_LSB+:LEN_W] = LEN_W'(len);
    return record;
  endfunction

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================
  // Everything read at the clock edge is the value of the cycle that ends
  // there, which is what the unit sampled.
  always @(posedge clk) begin
    int queue;
    int len;
    int reason;
    cycle++;

    if (rst_n) begin
      // Traffic of the cycle that ends here
      if (deq_rel_valid) begin
        queue = int'(deq_rel_data[DEC_QUEUE_LSB+:QUEUE_W]);
        len = int'(deq_rel_data[DEC_LEN_LSB+:LEN_W]);
        model_add(BANK_QUEUE_SENT, queue, len);
        model_add(BANK_SUB_SENT, sub_of(queue), len);
      end
      if (adm_evt_valid && adm_evt_data[EVT_REASON_LSB+:REASON_W] != DROP_INVALID_QUEUE) begin
        queue = int'(adm_evt_data[EVT_QUEUE_LSB+:QUEUE_W]);
        model_add(BANK_QUEUE_DROP, queue, int'(adm_drop_len));
        model_add(BANK_SUB_DROP, sub_of(queue), int'(adm_drop_len));
      end

      // A command takes the counter as it stands after the traffic of its
      // first cycle, and a clear starts the counter again from there
      if (cfg_tbl_valid && cmd_first) begin
        cmd_first = 1'b0;
        cmd_start = cycle;
        cmd_expect = model_value(bank_of(cmd_now.id), cmd_now.index);
        if (cmd_now.clear) begin
          model[bank_of(cmd_now.id)][cmd_now.index] = '{0, 0};
          touched[bank_of(cmd_now.id)][cmd_now.index] = 1'b1;
        end
      end

      if (sts_tbl_done) begin
        check(cmd_active && cfg_tbl_valid, "done without a command");
        check(sts_tbl_rdata[TE_PACKETS_LSB+:64] == cmd_expect.packets &&
              sts_tbl_rdata[TE_BYTES_LSB+:64] == cmd_expect.bytes,
              $sformatf("table %0d node %0d%s: got %0d packets %0d bytes, expected %0d and %0d",
                        cmd_now.id, cmd_now.index, cmd_now.clear ? " (clear)" : "",
                        sts_tbl_rdata[TE_PACKETS_LSB+:64], sts_tbl_rdata[TE_BYTES_LSB+:64],
                        cmd_expect.packets, cmd_expect.bytes));
        check(cycle - cmd_start <= 8, $sformatf("command took %0d cycles", cycle - cmd_start));
        cmd_active = 1'b0;
        cmd_done++;
      end
    end

    // Next command
    if (sts_tbl_done || !rst_n) begin
      cfg_tbl_valid <= 1'b0;
    end else if (!cmd_active && !cfg_tbl_valid && commands.size() > 0 && sts_init_done &&
                 commands[0].earliest <= cycle + 1) begin
      cmd_now = commands.pop_front();
      cmd_active = 1'b1;
      cmd_first = 1'b1;
      cmd_issued++;
      cfg_tbl_valid <= 1'b1;
      cfg_tbl_id <= TBL_ID_W'(cmd_now.id);
      cfg_tbl_index <= 16'(cmd_now.index);
      cfg_tbl_clear <= cmd_now.clear;
    end

    // Next traffic, at most once per slot on each stream
    deq_rel_valid <= 1'b0;
    adm_evt_valid <= 1'b0;
    adm_drop_len <= LEN_W'($urandom);
    if (rst_n && sts_init_done) begin
      if (force_rel.exists(cycle + 1)) begin
        deq_rel_valid <= 1'b1;
        deq_rel_data <= release_record(force_rel[cycle+1], $urandom_range(len_max, len_min));
      end else if (!deq_rel_valid && $urandom_range(99) < rel_pct) begin
        deq_rel_valid <= 1'b1;
        deq_rel_data <= release_record(random_queue(), $urandom_range(len_max, len_min));
      end

      if (force_drop.exists(cycle + 1) || (!adm_evt_valid && $urandom_range(99) < drop_pct)) begin
        queue = force_drop.exists(cycle + 1) ? force_drop[cycle+1] : random_queue();
        reason = $urandom_range(DROP_NO_DESCRIPTOR, DROP_ZERO_LENGTH);
        if (!force_drop.exists(cycle + 1) && $urandom_range(99) < invalid_pct) begin
          reason = DROP_INVALID_QUEUE;
          queue = (NUM_QUEUES < 65536) ? $urandom_range(65535, NUM_QUEUES) : random_queue();
        end
        adm_evt_valid <= 1'b1;
        adm_evt_data <= {COLOR_W'($urandom), REASON_W'(reason), QUEUE_W'(queue)};
        adm_drop_len <= LEN_W'($urandom_range(len_max, len_min));
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic command(int id, int index, bit clear, longint earliest = 0);
    command_t entry;
    entry.id = id;
    entry.index = index;
    entry.clear = clear;
    entry.earliest = earliest;
    commands.push_back(entry);
  endtask

  task automatic wait_commands();
    int waited = 0;
    int limit = 1000 + 20 * commands.size();
    while (commands.size() > 0 || cmd_active) begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "commands stuck: %0d left, %0d answered", commands.size(), cmd_done);
    end
  endtask

  function automatic int random_table();
    int ids[4] = '{TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_SUB_STATS, TBL_SUB_DROPS};
    return ids[$urandom_range(3)];
  endfunction

  function automatic int node_for(int id, int queue);
    return (id == TBL_SUB_STATS || id == TBL_SUB_DROPS) ? sub_of(queue) : queue;
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    wait_cycles(4);
    for (int b = 0; b < NUM_BANKS; b++) begin
      model[b].delete();
      touched[b].delete();
    end
    force_rel.delete();
    force_drop.delete();
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!sts_init_done) begin
      @(posedge clk);
      if (waited++ > NUM_QUEUES + 16) $fatal(1, "sts_init_done never rose");
    end
    check(waited >= NUM_QUEUES, $sformatf("initialization ended after %0d cycles", waited));
  endtask

  // Reads every node that saw traffic and compares it with the model
  task automatic final_sweep();
    int ids[4] = '{TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_SUB_STATS, TBL_SUB_DROPS};
    rel_pct = 0;
    drop_pct = 0;
    wait_cycles(4);
    foreach (ids[i]) begin
      bit nodes[int] = touched[bank_of(ids[i])];
      foreach (nodes[node]) command(ids[i], node, 1'b0);
    end
    wait_commands();
  endtask

  // Backdoor preload of one counter of one bank
  task automatic preload(int bank, int node, longint unsigned packets, longint unsigned bytes);
    case (bank)
      BANK_QUEUE_SENT: u_dut.u_queue_sent.u_ram.g_flops.mem[node] = {bytes, packets};
      BANK_QUEUE_DROP: u_dut.u_queue_drop.u_ram.g_flops.mem[node] = {bytes, packets};
      BANK_SUB_SENT:   u_dut.u_sub_sent.u_ram.g_flops.mem[node] = {bytes, packets};
      default:         u_dut.u_sub_drop.u_ram.g_flops.mem[node] = {bytes, packets};
    endcase
    model[bank][node] = '{packets, bytes};
    touched[bank][node] = 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Traffic every slot and random commands on a node range
  task automatic test_random(int lo, int hi, int count);
    node_lo = lo;
    node_hi = hi;
    rel_pct = 100;
    drop_pct = 100;
    for (int i = 0; i < count; i++) begin
      int id = random_table();
      command(id, node_for(id, random_queue()), $urandom_range(1), cycle + $urandom_range(6));
      wait_commands();
      if ($urandom_range(9) == 0) begin
        rel_pct = $urandom_range(100, 30);
        drop_pct = $urandom_range(100, 30);
      end
    end
    final_sweep();
  endtask

  // One node hit every slot by releases and drops, read and cleared often
  task automatic test_one_node();
    int queue = $urandom_range(NUM_QUEUES - 1);
    node_lo = queue;
    node_hi = queue;
    rel_pct = 100;
    drop_pct = 100;
    for (int i = 0; i < 400; i++) begin
      int id = random_table();
      command(id, node_for(id, queue), $urandom_range(3) != 0, cycle + $urandom_range(3));
      wait_commands();
    end
    final_sweep();
  endtask

  // Read-and-clear at every offset between the command and an update
  task automatic test_clear_offsets();
    int queue = $urandom_range(NUM_QUEUES - 1);
    node_lo = queue;
    node_hi = queue;
    for (int round = 0; round < 4; round++) begin
      for (int offset = -6; offset <= 6; offset++) begin
        int ids[4] = '{TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_SUB_STATS, TBL_SUB_DROPS};
        foreach (ids[i]) begin
          longint base = cycle + 12;
          rel_pct = 0;
          drop_pct = 0;
          // Lone updates around the command, one slot apart
          force_rel[base + offset] = queue;
          force_drop[base + offset] = queue;
          if (round > 0) begin
            // Background on the same node every slot, phase by round
            for (int k = -8; k <= 10; k += 2) begin
              if (k + round % 2 != offset && k + round % 2 != offset - 1 &&
                  k + round % 2 != offset + 1) begin
                force_rel[base + k + round % 2] = queue;
              end
              if (k + (round / 2) != offset && k + (round / 2) != offset - 1 &&
                  k + (round / 2) != offset + 1) begin
                force_drop[base + k + (round / 2)] = queue;
              end
            end
          end
          command(ids[i], node_for(ids[i], queue), 1'b1, base);
          wait_commands();
          wait_cycles(14);
          command(ids[i], node_for(ids[i], queue), 1'b0, cycle);
          wait_commands();
        end
      end
    end
    final_sweep();
  endtask

  // Carry from bit 31 to bit 32 and the 64-bit wrap, under consecutive updates
  task automatic test_carry();
    int queue = $urandom_range(NUM_QUEUES - 1);
    node_lo = queue;
    node_hi = queue;
    for (int round = 0; round < 24; round++) begin
      longint unsigned edge_value = (round % 2 == 0) ? CARRY_EDGE : WRAP_EDGE;
      int ids[4] = '{TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_SUB_STATS, TBL_SUB_DROPS};
      rel_pct = 0;
      drop_pct = 0;
      wait_cycles(8);
      foreach (ids[i]) begin
        preload(bank_of(ids[i]), node_for(ids[i], queue), edge_value - $urandom_range(2),
                edge_value - $urandom_range(3 * 16383));
      end
      rel_pct = 100;
      drop_pct = 100;
      wait_cycles($urandom_range(12, 2));
      foreach (ids[i]) begin
        command(ids[i], node_for(ids[i], queue), $urandom_range(1), cycle + $urandom_range(3));
      end
      wait_commands();
    end
    final_sweep();
  endtask

  // Counters come out of reset at zero whatever the RAM held
  task automatic test_init();
    int ids[4] = '{TBL_QUEUE_STATS, TBL_QUEUE_DROPS, TBL_SUB_STATS, TBL_SUB_DROPS};
    int nodes[$];
    node_lo = 0;
    node_hi = NUM_QUEUES - 1;
    rel_pct = 100;
    drop_pct = 100;
    wait_cycles(2000);
    for (int i = 0; i < 32; i++) nodes.push_back($urandom_range(NUM_QUEUES - 1));
    nodes.push_back(0);
    nodes.push_back(NUM_QUEUES - 1);
    foreach (nodes[i])
      foreach (ids[j])
        preload(bank_of(ids[j]), node_for(ids[j], nodes[i]), {$urandom, $urandom},
                {$urandom, $urandom});

    // Reset in mid-traffic, with a command waiting from the first cycle
    apply_reset();
    command(TBL_QUEUE_STATS, nodes[0], 1'b0);
    wait_init();
    wait_commands();
    rel_pct = 0;
    drop_pct = 0;
    foreach (nodes[i]) foreach (ids[j]) command(ids[j], node_for(ids[j], nodes[i]), 1'b0);
    wait_commands();
    test_random(0, NUM_QUEUES - 1, 200);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_few";
    $display("test %s: %0d subscribers, %0d queues each", test_name, NUM_SUBSCRIBERS,
             QUEUES_PER_SUBSCRIBER);
    apply_reset();
    wait_init();
    case (test_name)
      "random_few":    test_random(NUM_QUEUES / 2, NUM_QUEUES / 2 + 2 * QUEUES_PER_SUBSCRIBER - 1,
                                   1500);
      "random_many":   test_random(0, NUM_QUEUES - 1, 1500);
      "one_node":      test_one_node();
      "clear_offsets": test_clear_offsets();
      "carry":         test_carry();
      "init":          test_init();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(10);
    $display("commands %0d issued, %0d answered", cmd_issued, cmd_done);
    check(cmd_issued == cmd_done && cmd_done > 0, "commands lost");
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
