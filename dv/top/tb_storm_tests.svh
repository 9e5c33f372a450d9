// ============================================================================
// tb_storm_tests.svh : activation storms at the top level
// ============================================================================

  // ==========================================================================
  // Activation figures of the discipline mirror
  // ==========================================================================
  localparam int STORM_WITHHELD   = 5;
  localparam int STORM_BUFFERED   = 6;
  localparam int STORM_OVER_BOUND = 7;
  localparam int STORM_WAIT       = 32;
  localparam int STORM_WAIT_BOUND = 40;
  localparam int STORM_SLACK      = 48;
  localparam int STORM_SERVED     = 56;
  localparam int STORM_KINDS      = 7;

  // Worst wait of each activation kind in slots, with the bound of that
  // activation and the least slack below a bound
  task automatic activation_figures(string name);
    string kinds[STORM_KINDS] = '{"express", "class0_notice", "notice", "release", "queue_wake",
                                  "sub_wake", "fill"};
    for (int k = 0; k < STORM_KINDS; k++) begin
      int served = etm_model_discipline(STORM_SERVED + k);
      if (served == 0) begin
        $display("FIGURE %s_wait_%s none served", name, kinds[k]);
        continue;
      end
      $display("FIGURE %s_wait_%s %0d slots bound %0d least_slack %0d served %0d", name, kinds[k],
               etm_model_discipline(STORM_WAIT + k), etm_model_discipline(STORM_WAIT_BOUND + k),
               etm_model_discipline(STORM_SLACK + k), served);
    end
    $display("FIGURE %s list_writes two_appends=%0d buffered=%0d withheld=%0d over_bound=%0d", name,
             etm_model_discipline(DISC_COVER + COVER_TWO_APPENDS),
             etm_model_discipline(STORM_BUFFERED), etm_model_discipline(STORM_WITHHELD),
             etm_model_discipline(STORM_OVER_BOUND));
    expect_true(etm_model_discipline(STORM_OVER_BOUND) == 0,
                $sformatf("%0d activations waited beyond their bound",
                          etm_model_discipline(STORM_OVER_BOUND)));
  endtask

  // ==========================================================================
  // Parked subscribers waking during a notice storm
  // ==========================================================================
  // Shaped subscribers on port 1 park after every few packets and are woken
  // by the wheel, a quarter of them through the express queue, while
  // enqueues into empty queues of other subscribers arrive at one per slot on
  // port 0. Their wake-up activations meet the notice activations in every
  // slot.
  task automatic test_storm_parked_wake();
    int  shaped = 32;
    int  first_storm = 64;
    int  deep = 64;
    int  storm_classes = QUEUES_PER_SUBSCRIBER < 4 ? QUEUES_PER_SUBSCRIBER : 4;
    int  last_storm = first_storm + deep + 512 / storm_classes;
    real each = gbps(1.0);
    real worst = 0.0;
    real least = 1.0e9;
    start();
    warmup_releases = 20;
    set_port(0, PORT_RATE_MAX, 1 << 23, ONE_PACKET_OVERHEAD);
    set_port(1, PORT_RATE_MAX, 1 << 20);
    set_group(1, 1);
    for (int s = 0; s < shaped; s++) begin
      set_sub(s, 1, s % 4 == 0, .peak(rate(each)), .peak_burst(burst(256)));
      add_feed(qid(s, NORMAL_CLASS), 3, 64, 64);
    end

    // Deep queues keep port 0 busy, then single enqueues into empty queues.
    // The feeder gives each feed one enqueue per turn, so the storm is kept
    // to 512 queues on every build. A longer turn starves the shaped queues,
    // which then never empty their burst or park.
    if (last_storm > NUM_SUBSCRIBERS) last_storm = NUM_SUBSCRIBERS;
    for (int i = 0; i < 40; i++)
      for (int s = first_storm; s < first_storm + deep; s++) enqueue(qid(s, NORMAL_CLASS), 64);
    wait_enqueued();
    for (int s = first_storm + deep; s < last_storm; s++)
      for (int c = 0; c < storm_classes; c++) add_feed(qid(s, c), 1, 64, 64);
    set_enable(1'b1);
    feeding = 1'b1;
    wait_cycles(packets(60000));
    feeding = 1'b0;

    for (int s = 0; s < shaped; s++) begin
      real measured = measured_rate(qid(s, NORMAL_CLASS));
      real error = error_percent(measured, each);
      if (error > worst) worst = error;
      if (measured < least) least = measured;
    end
    $display("FIGURE storm_parked_wake_rate least %0.5f bytes/cycle setting %0.5f", least, each);
    figure("storm_parked_wake_rate_error", worst, "%", 0.5, 1'b0);
    activation_figures("storm_parked_wake");
    expect_true(etm_model_discipline(STORM_SERVED + 5) + etm_model_discipline(STORM_SERVED) > 0,
                "no subscriber wake-up activation served");
    expect_true(etm_model_discipline(STORM_SERVED + 1) + etm_model_discipline(STORM_SERVED + 2) > 0,
                "no notice activation served");
    quiet();
    for (int s = 0; s < shaped; s += 7) check_path_buckets(qid(s, NORMAL_CLASS));
  endtask

  task automatic run_storm_test(string name);
    case (name)
      "storm_parked_wake": test_storm_parked_wake();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
