// ============================================================================
// etm_sch_act_copy.v : subscriber state copies of the second activation
// ============================================================================

module etm_sch_act_copy (
    clk,
    phase,
    init_active,
    init_addr,
    scfg_wr_valid,
    scfg_wr_sub,
    scfg_wr_data,
    rd_sub,
    rd_group,
    rd_prio_en,
    rd_ph,
    rd_ch_sign,
    rd_flight,
    rd_dep,
    ph_wr_en,
    ch_wr_en,
    hr_wr_addr,
    ph_wr_data,
    ch_wr_sign,
    flight_wr_en,
    flight_wr_addr,
    flight_wr_sum,
    dep_wr_en,
    dep_wr_addr,
    dep_wr_data
);

`include "etm_params.vh"

  input  wire                        clk;
  input  wire                        phase;
  input  wire                        init_active;
  // Subscriber buses are 14 bits wide and smaller builds use the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [13:0]                 init_addr;

  // Table writes of the subscriber configuration (phase 0)
  input  wire                        scfg_wr_valid;
  input  wire [13:0]                 scfg_wr_sub;
  input  wire [25:0]                 scfg_wr_data;

  // Read of the second activation (phase 1)
  input  wire [13:0]                 rd_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [8:0]                  rd_group;
  output wire                        rd_prio_en;
  output wire [25:0]                 rd_ph;
  output wire                        rd_ch_sign;
  output wire [21:0]                 rd_flight;
  output wire [33:0]                 rd_dep;

  // Writes of the original RAMs
  input  wire                        ph_wr_en;
  input  wire                        ch_wr_en;
  input  wire [SUB_IDX_W-1:0]        hr_wr_addr;
  input  wire [25:0]                 ph_wr_data;
  input  wire                        ch_wr_sign;
  input  wire                        flight_wr_en;
  input  wire [SUB_IDX_W-1:0]        flight_wr_addr;
  input  wire [21:0]                 flight_wr_sum;
  input  wire                        dep_wr_en;
  input  wire [SUB_IDX_W-1:0]        dep_wr_addr;
  input  wire [33:0]                 dep_wr_data;

  wire [SUB_IDX_W-1:0] read_sub = rd_sub[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] init_sub = init_addr[SUB_IDX_W-1:0];
  wire [9:0]           scfg_rd;

  // ==========================================================================
  // Group and priority enable
  // ==========================================================================
  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(10)
  ) u_scfg (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(read_sub),
      .rd_data(scfg_rd),
      .wr_en  (init_active || (!phase && scfg_wr_valid)),
      .wr_addr(init_active ? init_sub : scfg_wr_sub[SUB_IDX_W-1:0]),
      .wr_data(init_active ? 10'd0 : scfg_wr_data[17:8])
  );

  assign rd_group   = scfg_rd[9:1];
  assign rd_prio_en = scfg_rd[0];

  // ==========================================================================
  // Headrooms, flight sum and departures
  // ==========================================================================
  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(26)
  ) u_ph (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(read_sub),
      .rd_data(rd_ph),
      .wr_en  (ph_wr_en),
      .wr_addr(hr_wr_addr),
      .wr_data(ph_wr_data)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(1)
  ) u_ch_sign (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(read_sub),
      .rd_data(rd_ch_sign),
      .wr_en  (ch_wr_en),
      .wr_addr(hr_wr_addr),
      .wr_data(ch_wr_sign)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(22)
  ) u_flight (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(read_sub),
      .rd_data(rd_flight),
      .wr_en  (flight_wr_en),
      .wr_addr(flight_wr_addr),
      .wr_data(flight_wr_sum)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(34)
  ) u_dep (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(read_sub),
      .rd_data(rd_dep),
      .wr_en  (dep_wr_en),
      .wr_addr(dep_wr_addr),
      .wr_data(dep_wr_data)
  );

endmodule
