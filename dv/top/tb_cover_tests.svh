// ============================================================================
// tb_cover_tests.svh : stimulus for unreached cover points
// ============================================================================

  // ==========================================================================
  // Reset between edges with transfers offered
  // ==========================================================================
  // rst_n falls half a cycle after an edge that left enqueue TVALID high with
  // descriptors stored, so the block enters reset with a transfer offered.
  // The dequeue stream is stalled, slow or free running in turn.
  task automatic test_cover_reset_offered();
    int ready_pct[3] = '{0, 30, 100};
    int queue = qid(1, NORMAL_CLASS);
    int waited;

    start();
    for (int round = 0; round < 3; round++) begin
      random_config(8);
      set_enable(1'b1);
      deq_ready_pct = ready_pct[round];
      free_ready_pct = 50;
      for (int i = 0; i < 48; i++)
        enqueue(qid($urandom_range(7), $urandom_range(QUEUES_PER_SUBSCRIBER - 1)),
                $urandom_range(64, 1500));

      // Wait for an offer with descriptors stored, at a random depth
      waited = 0;
      wait_cycles($urandom_range(20, 60));
      forever begin
        @(negedge clk);
        if (enq_tvalid && etm_model_outstanding(now()) > 0) break;
        waited++;
        if (waited > 20000) break;
      end
      expect_true(enq_tvalid && etm_model_outstanding(now()) > 0,
                  $sformatf("round %0d: no enqueue offered with descriptors stored", round));
      $display("round %0d: reset at cycle %0d with %0d descriptors stored, %0d waiting",
               round, now(), etm_model_outstanding(now()), enq_fifo.size());

      apply_reset($urandom_range(1, 6));
      first_cycle_read();
      wait_init();
    end

    // Traffic after the last reset, every release against the model
    random_config(8);
    set_enable(1'b1);
    deq_ready_pct = 100;
    free_ready_pct = 100;
    random_traffic(200, 0);
    quiet();
    check_path_buckets(queue);
  endtask

  task automatic run_cover_test(string name);
    case (name)
      "cover_reset_offered": test_cover_reset_offered();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
