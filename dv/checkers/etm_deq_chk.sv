// ============================================================================
// etm_deq_chk.sv : dequeue arbiter stream, staging and release rules
// ============================================================================

module etm_deq_chk #(
    parameter integer NUM_PORTS     = 4,
    parameter integer PORT_W        = 2,
    parameter integer PRIO_CREDIT   = 4,
    parameter integer NORMAL_CREDIT = 16,
    parameter integer FET_W         = 138,
    parameter integer TIME_W        = 32,
    parameter integer DEC_PORT_LSB  = 7
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [TIME_W-1:0]    now,
    input wire                 cfg_mode_100g,
    input wire                 qtb_deq_valid,
    input wire [FET_W-1:0]     qtb_deq_data,
    input wire                 m_axis_deq_tvalid,
    input wire                 m_axis_deq_tready,
    input wire [63:0]          m_axis_deq_tdata,
    input wire [1:0]           m_axis_deq_tdest,
    input wire [0:0]           m_axis_deq_tuser,
    input wire                 deq_rel_valid,
    input wire [FET_W-1:0]     deq_rel_data,
    input wire [TIME_W-1:0]    deq_rel_time,
    input wire [NUM_PORTS-1:0] prio_push,
    input wire [NUM_PORTS-1:0] prio_pop,
    input wire [NUM_PORTS-1:0] normal_push,
    input wire [NUM_PORTS-1:0] normal_pop,
    input wire [NUM_PORTS-1:0] prio_request,
    input wire [NUM_PORTS-1:0] pause_sync,
    input wire [NUM_PORTS-1:0] budget_negative,
    input wire                 pick_valid,
    input wire                 pick_prio,
    input wire [PORT_W-1:0]    pick_port,
    input wire [FET_W-1:0]     out_record
);

  wire handshake = m_axis_deq_tvalid && m_axis_deq_tready;

  // ==========================================================================
  // Stream rules
  // ==========================================================================
  etm_axis_chk #(
      .DATA_W(64),
      .DEST_W(2),
      .USER_W(1)
  ) u_axis_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_deq_tvalid),
      .tready(m_axis_deq_tready),
      .tdata (m_axis_deq_tdata),
      .tdest (m_axis_deq_tdest),
      .tuser (m_axis_deq_tuser)
  );

  a_one_per_slot : assert property (@(posedge clk) disable iff (!rst_n)
      handshake |=> !m_axis_deq_tvalid)
    else $error("Two presentations in one slot");

  a_tdest_port : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_deq_tvalid |-> m_axis_deq_tdest == out_record[DEC_PORT_LSB+:PORT_W])
    else $error("TDEST differs from the record's port");

  // ==========================================================================
  // Staging bounds
  // ==========================================================================
  // Occupancy is counted here from the FIFO strobes, independently of the
  // FIFO's own counter.
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_bound
      integer prio_level;
      integer normal_level;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prio_level   <= 0;
          normal_level <= 0;
        end else begin
          prio_level   <= prio_level + (prio_push[p] ? 1 : 0) - (prio_pop[p] ? 1 : 0);
          normal_level <= normal_level + (normal_push[p] ? 1 : 0) - (normal_pop[p] ? 1 : 0);
        end
      end

      a_prio_credit : assert property (@(posedge clk) disable iff (!rst_n)
          !(prio_push[p] && prio_level >= PRIO_CREDIT))
        else $error("Priority staging of port %0d overflows", p);

      a_normal_credit : assert property (@(posedge clk) disable iff (!rst_n)
          !(normal_push[p] && normal_level >= NORMAL_CREDIT))
        else $error("Normal staging of port %0d overflows", p);

      a_prio_underflow : assert property (@(posedge clk) disable iff (!rst_n)
          !(prio_pop[p] && prio_level == 0))
        else $error("Priority staging of port %0d pops while empty", p);

      a_normal_underflow : assert property (@(posedge clk) disable iff (!rst_n)
          !(normal_pop[p] && normal_level == 0))
        else $error("Normal staging of port %0d pops while empty", p);
    end
  endgenerate

  a_mode_port0 : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_mode_100g && qtb_deq_valid |-> qtb_deq_data[DEC_PORT_LSB+:PORT_W] == 0)
    else $error("Record for ports 1 to 3 in 1x100G mode");

  // ==========================================================================
  // Arbiter rules
  // ==========================================================================
  a_pick_open : assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> !pause_sync[pick_port] && !budget_negative[pick_port])
    else $error("Pick of a paused port or one with a negative budget");

  a_pick_prio_first : assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (|prio_request) |-> pick_prio)
    else $error("Normal pick while a priority descriptor is staged on an open port");

  a_pick_free : assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> !m_axis_deq_tvalid)
    else $error("Pick while a descriptor is presented");

  // ==========================================================================
  // Release
  // ==========================================================================
  a_release_follows : assert property (@(posedge clk) disable iff (!rst_n)
      handshake |=> deq_rel_valid)
    else $error("Handshake without release");

  a_release_only : assert property (@(posedge clk) disable iff (!rst_n)
      !handshake |=> !deq_rel_valid)
    else $error("Release without handshake");

  a_release_record : assert property (@(posedge clk) disable iff (!rst_n)
      handshake |=> deq_rel_data == $past(out_record) && deq_rel_time == $past(now))
    else $error("Release record or time differs from the handshake");

endmodule

bind etm_deq etm_deq_chk #(
    .NUM_PORTS    (NUM_PORTS),
    .PORT_W       (PORT_W),
    .PRIO_CREDIT  (PRIO_CREDIT),
    .NORMAL_CREDIT(NORMAL_CREDIT),
    .FET_W        (FET_W),
    .TIME_W       (TIME_W),
    .DEC_PORT_LSB (DEC_PORT_LSB)
) u_deq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .now              (now),
    .cfg_mode_100g    (cfg_mode_100g),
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
    .prio_push        (prio_push),
    .prio_pop         (prio_pop),
    .normal_push      (normal_push),
    .normal_pop       (normal_pop),
    .prio_request     (prio_request),
    .pause_sync       (pause_sync),
    .budget_negative  (budget_negative),
    .pick_valid       (pick_valid),
    .pick_prio        (pick_prio),
    .pick_port        (pick_port),
    .out_record       (out_record_q)
);
