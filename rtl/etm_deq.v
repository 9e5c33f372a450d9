// ============================================================================
// etm_deq.v : dequeue staging, port arbiter and release
// ============================================================================

module etm_deq (
    clk,
    rst_n,
    now,
    cfg_mode_100g,
    cfg_port_rate,
    cfg_port_burst,
    port_pause,
    qtb_deq_valid,
    qtb_deq_data,
    m_axis_deq_tvalid,
    m_axis_deq_tready,
    m_axis_deq_tdata,
    m_axis_deq_tdest,
    m_axis_deq_tuser,
    deq_rel_valid,
    deq_rel_data,
    deq_rel_time,
    deq_sch_budget
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer RATE_W  = 16;
  localparam integer BURST_W = 24;

  input  wire                         clk;
  input  wire                         rst_n;
  input  wire [TIME_W-1:0]            now;
  input  wire                         cfg_mode_100g;
  input  wire [NUM_PORTS*RATE_W-1:0]  cfg_port_rate;
  input  wire [NUM_PORTS*BURST_W-1:0] cfg_port_burst;
  input  wire [NUM_PORTS-1:0]         port_pause;
  input  wire                         qtb_deq_valid;
  input  wire [FET_W-1:0]             qtb_deq_data;
  output wire                         m_axis_deq_tvalid;
  input  wire                         m_axis_deq_tready;
  output wire [ENQ_W-1:0]             m_axis_deq_tdata;
  output wire [PORT_W-1:0]            m_axis_deq_tdest;
  output wire [0:0]                   m_axis_deq_tuser;
  output reg                          deq_rel_valid;
  output reg  [FET_W-1:0]             deq_rel_data;
  output reg  [TIME_W-1:0]            deq_rel_time;
  output wire [NUM_PORTS*HR_W-1:0]    deq_sch_budget;

  localparam [PORT_W-1:0] LAST_PORT = {PORT_W{1'b1}};

  // ==========================================================================
  // Pause synchronizer
  // ==========================================================================
  wire [NUM_PORTS-1:0] pause_sync;

  etm_sync #(
      .WIDTH(NUM_PORTS)
  ) u_pause_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(port_pause),
      .sync_out(pause_sync)
  );

  // ==========================================================================
  // Staging FIFOs
  // ==========================================================================
  wire [PORT_W-1:0] in_port = qtb_deq_data[DEC_PORT_LSB+:PORT_W];
  wire              in_prio = qtb_deq_data[DEC_PRIO_BIT];

  wire [NUM_PORTS-1:0] prio_push;
  wire [NUM_PORTS-1:0] prio_pop;
  wire [NUM_PORTS-1:0] prio_empty;
  wire [NUM_PORTS*FET_W-1:0] prio_head;

  wire [NUM_PORTS-1:0] normal_push;
  wire [NUM_PORTS-1:0] normal_pop;
  wire [NUM_PORTS-1:0] normal_empty;
  wire [NUM_PORTS*FET_W-1:0] normal_head;

  // Full and count are left open because the credits of the scheduler keep
  // every FIFO from overflowing and the bound checker asserts it.
  genvar p;
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_stage
      assign prio_push[p]   = qtb_deq_valid && (in_port == p) && in_prio;
      assign normal_push[p] = qtb_deq_valid && (in_port == p) && !in_prio;

      etm_fifo #(
          .DEPTH(PRIO_CREDIT),
          .WIDTH(FET_W)
      ) u_prio (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (prio_push[p]),
          .push_data(qtb_deq_data),
          .pop      (prio_pop[p]),
          .pop_data (prio_head[p*FET_W+:FET_W]),
          .empty    (prio_empty[p]),
          .full     (),
          .count    ()
      );

      etm_fifo #(
          .DEPTH(NORMAL_CREDIT),
          .WIDTH(FET_W)
      ) u_normal (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (normal_push[p]),
          .push_data(qtb_deq_data),
          .pop      (normal_pop[p]),
          .pop_data (normal_head[p*FET_W+:FET_W]),
          .empty    (normal_empty[p]),
          .full     (),
          .count    ()
      );
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Port byte budgets
  // ==========================================================================
  // Presented descriptor
  reg                  out_valid_q;
  reg  [FET_W-1:0]     out_record_q;
  reg  [PORT_W-1:0]    out_port_q;

  wire                 handshake = out_valid_q && m_axis_deq_tready;
  wire [PORT_W-1:0]    out_port  = out_port_q;
  wire [DEBIT_W-1:0]   out_debit = out_record_q[DEC_DEBIT_LSB+:DEBIT_W];
  wire [NUM_PORTS-1:0] budget_negative;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_budget
      etm_deq_budget u_budget (
          .clk        (clk),
          .rst_n      (rst_n),
          .rate       (cfg_port_rate[p*RATE_W+:RATE_W]),
          .burst      (cfg_port_burst[p*BURST_W+:BURST_W]),
          .debit_valid(handshake && (out_port == p)),
          .debit      (out_debit),
          .negative   (budget_negative[p]),
          .ahead      (deq_sch_budget[p*HR_W+:HR_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Port arbiter
  // ==========================================================================
  // The search starts after the port served last, which comes last
  function automatic [PORT_W:0] round_robin;
    input [NUM_PORTS-1:0] request;
    input [PORT_W-1:0] last;
    integer step;
    reg [PORT_W-1:0] candidate;
    begin
      round_robin = {(PORT_W + 1) {1'b0}};
      for (step = NUM_PORTS; step >= 1; step = step - 1) begin
        candidate = last + step[PORT_W-1:0];
        if (request[candidate]) begin
          round_robin = {1'b1, candidate};
        end
      end
    end
  endfunction

  reg  [PORT_W-1:0]    prio_last_q;
  reg  [PORT_W-1:0]    normal_last_q;

  wire [NUM_PORTS-1:0] port_used      = cfg_mode_100g ? {{(NUM_PORTS - 1) {1'b0}}, 1'b1} :
                                                        {NUM_PORTS{1'b1}};
  wire [NUM_PORTS-1:0] port_open      = port_used & ~pause_sync & ~budget_negative;
  wire [NUM_PORTS-1:0] prio_request   = port_open & ~prio_empty;
  wire [NUM_PORTS-1:0] normal_request = port_open & ~normal_empty;

  wire [PORT_W:0]      prio_choice    = round_robin(prio_request, prio_last_q);
  wire [PORT_W:0]      normal_choice  = round_robin(normal_request, normal_last_q);

  wire                 pick_prio      = prio_choice[PORT_W];
  wire                 pick_valid     = !out_valid_q && (prio_choice[PORT_W] ||
                                                         normal_choice[PORT_W]);
  wire [PORT_W-1:0]    pick_port      = pick_prio ? prio_choice[PORT_W-1:0] :
                                                    normal_choice[PORT_W-1:0];
  wire [FET_W-1:0]     pick_record    = pick_prio ? prio_head[pick_port*FET_W+:FET_W] :
                                                    normal_head[pick_port*FET_W+:FET_W];

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_pop
      assign prio_pop[p]   = pick_valid && pick_prio && (pick_port == p);
      assign normal_pop[p] = pick_valid && !pick_prio && (pick_port == p);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_last_q   <= LAST_PORT;
      normal_last_q <= LAST_PORT;
    end else if (pick_valid) begin
      if (pick_prio) begin
        prio_last_q <= pick_port;
      end else begin
        normal_last_q <= pick_port;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  // A new descriptor is loaded only into an empty register, so presentations
  // are at least one slot apart and the stream never changes before its
  // handshake.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (pick_valid) begin
      out_valid_q <= 1'b1;
    end else if (handshake) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      out_record_q <= pick_record;
    end
  end

  // TDEST is held in its own reset flops, so it is known from reset on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_port_q <= {PORT_W{1'b0}};
    end else if (pick_valid) begin
      out_port_q <= pick_record[DEC_PORT_LSB+:PORT_W];
    end
  end

  // Stream word in the enqueue layout
  assign m_axis_deq_tvalid                          = out_valid_q;
  assign m_axis_deq_tdata[ENQ_HANDLE_LSB+:HANDLE_W] = out_record_q[FET_HANDLE_LSB+:HANDLE_W];
  assign m_axis_deq_tdata[ENQ_QUEUE_LSB+:QUEUE_W]   = out_record_q[DEC_QUEUE_LSB+:QUEUE_W];
  assign m_axis_deq_tdata[ENQ_LEN_LSB+:LEN_W]       = out_record_q[DEC_LEN_LSB+:LEN_W];
  assign m_axis_deq_tdata[ENQ_COLOR_LSB+:COLOR_W]   = out_record_q[FET_COLOR_LSB+:COLOR_W];
  assign m_axis_deq_tdest                           = out_port;
  assign m_axis_deq_tuser                           = out_record_q[FET_ERR_BIT];

  // ==========================================================================
  // Release
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_rel_valid <= 1'b0;
    end else begin
      deq_rel_valid <= handshake;
    end
  end

  always @(posedge clk) begin
    if (handshake) begin
      deq_rel_data <= out_record_q;
      deq_rel_time <= now;
    end
  end

endmodule
