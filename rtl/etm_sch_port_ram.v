// ============================================================================
// etm_sch_port_ram.v : group RAMs of the port level
// ============================================================================

module etm_sch_port_ram (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  phase,
    output reg                   clearing,

    // Read addresses
    input  wire [8:0]            late_group,
    input  wire [8:0]            rel_pre_group,

    // Late debit and release writes (phase 0)
    input  wire                  late_write,
    input  wire [8:0]            late_write_group,
    input  wire [21:0]           late_write_flight,
    input  wire                  late_write_drr,
    input  wire [25:0]           late_write_deficit,
    input  wire                  rel_write,
    input  wire [8:0]            rel_write_group,
    input  wire [25:0]           rel_write_peak,
    input  wire [21:0]           rel_write_flight,

    // Peak wake-up and configuration return write (phase 1)
    input  wire                  wake_write,
    input  wire [8:0]            wake_write_group,
    input  wire [25:0]           wake_write_peak,
    input  wire                  wake_write_clamp,
    input  wire [25:0]           wake_write_bound,

    // Configuration return, read in phase 1
    input  wire [8:0]            cfg_read_group,
    input  wire [8:0]            clamp_group,

    // Read data
    output wire [25:0]           peak_rd,
    output wire [21:0]           flight_rd,
    output wire [21:0]           flight_copy_rd,
    output wire [21:0]           late_flight,
    output wire [25:0]           deficit_rd
);

`include "etm_params.vh"

  localparam integer FLIGHT_W = 22;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================
  // The scheduler's own sweep covers only NUM_SUBSCRIBERS words, which is
  // fewer than the groups in the smallest builds, so the peak and flight
  // RAMs are cleared here, one word a cycle.
  reg [GROUP_IDX_W-1:0] clear_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= {GROUP_IDX_W{1'b0}};
    end else if (clearing) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == NUM_GROUPS[GROUP_IDX_W-1:0] - 1'b1) begin
        clearing <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write stages
  // ==========================================================================
  // The release's flight sum is written in the phase 1 after its phase 0,
  // where the RAMs have a free write cycle.
  reg                   rel_w_q;
  reg [GROUP_IDX_W-1:0] rel_w_group;
  reg [FLIGHT_W-1:0]    rel_w_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_w_q      <= 1'b0;
      rel_w_group  <= {GROUP_IDX_W{1'b0}};
      rel_w_flight <= {FLIGHT_W{1'b0}};
    end else begin
      rel_w_q      <= rel_write;
      rel_w_group  <= rel_write_group;
      rel_w_flight <= rel_write_flight;
    end
  end

  wire [HR_W-1:0] wake_w_data = (wake_write_clamp &&
                                 ($signed(wake_write_peak) > $signed(wake_write_bound))) ?
                                wake_write_bound : wake_write_peak;

  // ==========================================================================
  // RAMs
  // ==========================================================================
  // The peak RAM is read in phase 1 for a clamp return. Phase 0 writes
  // the release's peak, the late flight sum and the late deficit. Phase 1
  // writes a peak wake-up and the release's flight sum.
  etm_sch_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(HR_W)
  ) u_peak (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase ? clamp_group : late_group),
      .rd_data(peak_rd),
      .wr_en  (clearing || rel_write || wake_write),
      .wr_addr(clearing ? clear_addr : (phase ? wake_write_group : rel_write_group)),
      .wr_data(clearing ? {HR_W{1'b0}} : (phase ? wake_w_data : rel_write_peak))
  );

  etm_sch_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(FLIGHT_W)
  ) u_flight (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase ? rel_pre_group : late_group),
      .rd_data(flight_rd),
      .wr_en  (clearing || late_write || rel_w_q),
      .wr_addr(clearing ? clear_addr : (phase ? rel_w_group : late_write_group)),
      .wr_data(clearing ? {FLIGHT_W{1'b0}} : (phase ? rel_w_flight : late_write_flight))
  );

  // The copy takes every flight write and is read by a configuration return
  etm_sch_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(FLIGHT_W)
  ) u_flight_copy (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(cfg_read_group),
      .rd_data(flight_copy_rd),
      .wr_en  (clearing || late_write || rel_w_q),
      .wr_addr(clearing ? clear_addr : (phase ? rel_w_group : late_write_group)),
      .wr_data(clearing ? {FLIGHT_W{1'b0}} : (phase ? rel_w_flight : late_write_flight))
  );

  etm_sch_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(DEFICIT_W)
  ) u_deficit (
      .clk    (clk),
      .rd_en  (!phase),
      .rd_addr(late_group),
      .rd_data(deficit_rd),
      .wr_en  (late_write && late_write_drr),
      .wr_addr(late_write_group),
      .wr_data(late_write_deficit)
  );

  // ==========================================================================
  // Release flight forward
  // ==========================================================================
  // The release's flight write of a phase 1 missed the late read of the
  // phase 0 before it, so it is taken in for the late capture.
  assign late_flight = (rel_w_q && (rel_w_group == late_group)) ? rel_w_flight : flight_rd;

endmodule
