// ============================================================================
// tb_sch_act.sv : wake-up room of the activation queues at the mark
// ============================================================================

module tb_sch_act;

`include "etm_params.vh"
`include "etm_defs.vh"

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg             phase = 1'b0;
  reg             init_active = 1'b1;
  reg  [13:0]     init_addr = '0;
  reg             sch_init_done = 1'b0;
  reg             wq_act_valid = 1'b0;
  reg  [SUB_W-1:0] wq_act_sub = '0;
  reg             ws_act_valid = 1'b0;
  reg  [SUB_W-1:0] ws_act_sub = '0;
  reg             ws_rd_valid = 1'b0;
  reg  [SUB_W-1:0] ws_rd_sub = '0;
  reg             act_withhold = 1'b0;
  reg  [1:0]      tok_wait = 2'b00;
  wire            wake_room;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_sch_act dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase            (phase),
      .init_active      (init_active),
      .init_addr        (init_addr),
      .sch_init_done    (sch_init_done),
      .cfg_tbl_valid    (1'b0),
      .cfg_tbl_write    (1'b0),
      .cfg_tbl_id       ('0),
      .cfg_tbl_index    ('0),
      .cfg_tbl_wdata    ('0),
      .sch_tbl_done     (),
      .sch_tbl_busy     (),
      .sch_tbl_rdata    (),
      .cache_act_valid  (1'b0),
      .cache_act_sub    ('0),
      .cache_act_class0 (1'b0),
      .cache_act_fill   (1'b0),
      .rel_rd_valid     (1'b0),
      .rel_rd_sub       ('0),
      .ws_rd_valid      (ws_rd_valid),
      .ws_rd_sub        (ws_rd_sub),
      .notice_rd_valid  (1'b0),
      .notice_rd_sub    ('0),
      .edit_valid       (1'b0),
      .edit_remove      (1'b0),
      .edit_group       ('0),
      .edit_list        ('0),
      .edit_head        ('0),
      .move_valid       (1'b0),
      .move_list        ('0),
      .unlink_valid     (1'b0),
      .list_ne_prio     ('0),
      .list_ne_commit   ('0),
      .list_ne_excess   ('0),
      .rel_act_valid    (1'b0),
      .rel_act_sub      ('0),
      .rel_act_prio     (1'b0),
      .rel_act_commit   (1'b0),
      .rel_act_sdep     ('0),
      .wq_act_valid     (wq_act_valid),
      .wq_act_sub       (wq_act_sub),
      .wq_act_prio      (1'b0),
      .ws_act_valid     (ws_act_valid),
      .ws_act_sub       (ws_act_sub),
      .ws_act_prio      (1'b0),
      .ws_act_live      (1'b1),
      .ws_act_peak      (1'b1),
      .ws_act_commit    (1'b0),
      .rel_backlog      (),
      .fill_room        (),
      .wake_room        (wake_room),
      .cfg_room         (),
      .tok_wait         (tok_wait),
      .act_sub_sel      (),
      .aux_queue_sel    (),
      .aux_sub          (),
      .aux_scfg         ('0),
      .aux_sph          ('0),
      .aux_sch_sign     (1'b0),
      .aux_sflight      ('0),
      .aux_sdep         ('0),
      .aux_qweight      ('0),
      .arr_data         ('0),
      .rel_arr_data     ('0),
      .memb_data        ('0),
      .act_withhold     (act_withhold),
      .second_app_word  (),
      .tog_app_wr_en    (1'b0),
      .tog_app_wr_data  ('0),
      .tog_stage_wr_en  (1'b0),
      .tog_stage_wr_data('0),
      .tog_rem_wr_en    (1'b0),
      .tog_rem_wr_data  ('0),
      .second_sub_sel   (),
      .second_prio_en   (1'b0),
      .second_sph       ('0),
      .second_sch_sign  (1'b0),
      .second_sflight   ('0),
      .second_sdep      ('0),
      .second_arr       ('0),
      .grp_rd_port      ('0),
      .grp_rd_weight    ('0),
      .grp_rd_idle      (1'b0),
      .app_valid        (),
      .app_second_valid (),
      .app_second_sub   (),
      .scfg_wr_valid    (),
      .scfg_wr_data     (),
      .qwt_wr_valid     (),
      .grp_wr_valid     (),
      .cfg_access       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Checks
  // ==========================================================================
  int     errors = 0;
  longint checks = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================
  // Activations waiting in the queue and subscriber wake-up queues as a
  // cycle starts, with the pushes and pops of the cycle before counted.
  // Only wake-up activations are pushed, never to the express queue, so each
  // is served as soon as the service is not withheld.
  int     waiting[2] = '{0, 0};
  bit     wait_q[2]  = '{1'b0, 1'b0};
  int     next_sub[2] = '{0, 0};
  longint reached[2][3];
  int     step_seen[3][3];

  function automatic int mark(input int level);
    return wait_q[level] ? 27 : 28;
  endfunction

  // Push and pop of one level in the current phase 1 cycle
  function automatic int step_of(input bit push, input bit pop);
    return push && !pop ? 1 : (pop && !push ? 2 : 0);
  endfunction

  // Inputs of the coming cycle, chosen to keep the counts around the mark
  task automatic drive();
    phase = ~phase;
    wq_act_valid = 1'b0;
    ws_act_valid = 1'b0;
    ws_rd_valid  = 1'b0;
    if ($urandom_range(0, 49) == 0) tok_wait = 2'($urandom);
    if (phase) begin
      act_withhold = ($urandom_range(0, 99) < 50);
      for (int level = 0; level < 2; level++) begin
        int limit;
        bit push;
        limit = (waiting[level] < 25) ? 90 : (waiting[level] > 29) ? 0 : 55;
        push  = ($urandom_range(0, 99) < limit) && waiting[level] < 30;
        if (level == 0) begin
          wq_act_valid = push;
          wq_act_sub   = SUB_W'(next_sub[0]);
        end else begin
          ws_act_valid = push;
          ws_act_sub   = SUB_W'(next_sub[1]);
        end
        if (push) next_sub[level] = (next_sub[level] + 1) % NUM_SUBSCRIBERS;
      end
    end else begin
      // The subscriber filter reads the subscriber in the phase 0 before
      ws_rd_valid = 1'b1;
      ws_rd_sub   = SUB_W'(next_sub[1]);
    end
  endtask

  // Compare the room of this cycle and advance the model by its pushes and
  // pops. Called between the edges, after the inputs of the cycle are set.
  task automatic step();
    bit room;
    room = !phase && !init_active && waiting[0] < mark(0) && waiting[1] < mark(1);
    check(wake_room == room,
          $sformatf("room %0b, expected %0b with %0d and %0d waiting (wait %0b%0b, phase %0b)",
                    wake_room, room, waiting[0], waiting[1], wait_q[1], wait_q[0], phase));
    for (int level = 0; level < 2; level++) begin
      bit push;
      bit pop;
      push = phase && ((level == 0) ? wq_act_valid : ws_act_valid);
      pop  = phase && !act_withhold && waiting[level] > 0;
      if (phase) begin
        int near;
        near = waiting[level] - mark(level) + 1;
        if (near >= 0 && near <= 2) begin
          reached[level][near]++;
          step_seen[near][step_of(push, pop)]++;
        end
      end
      waiting[level] += int'(push) - int'(pop);
      wait_q[level] = tok_wait[level];
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  int runs = 20000;

  initial begin
    void'($value$plusargs("runs=%d", runs));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    // As in the scheduler, the sweep starts in phase 0 and its last address
    // falls in a phase 1 cycle, so the first cycle after it can take a wake-up
    for (int s = 0; s < NUM_SUBSCRIBERS; s++) begin
      init_addr = 14'(s);
      phase     = s[0];
      step();
      @(negedge clk);
    end
    init_active   = 1'b0;
    sch_init_done = 1'b1;
    cycle = 0;

    for (int c = 0; c < runs; c++) begin
      drive();
      #0 step();
      @(negedge clk);
      cycle++;
    end

    $display("FIGURE act_room reached below=%0d,%0d at=%0d,%0d above=%0d,%0d",
             reached[0][0], reached[1][0], reached[0][1], reached[1][1], reached[0][2], reached[1][2]);
    for (int near = 0; near < 3; near++) begin
      for (int kind = 0; kind < 3; kind++) begin
        check(step_seen[near][kind] > 0,
              $sformatf("count %0d from the mark never met with step %0d", near - 1, kind));
      end
    end
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
