// ============================================================================
// etm_sch_sub_ram.v : subscriber state RAMs and their copies
// ============================================================================

module etm_sch_sub_ram (
    clk,
    phase,
    init_active,
    init_sub,
    pick_rd,
    head_sub,
    head_q,
    rd_sub,
    rel_rd,
    rel_sub,
    wr_rel_sub,
    aux_rd_en,
    aux_sub,
    ws_valid,
    ws_sub,
    wq_valid,
    wq_sub,
    scfg_wr_valid,
    scfg_wr_sub,
    scfg_wr_data,
    pick_moved,
    sflight_new,
    sdef_wr,
    sdef_new,
    sptr_wr_q,
    sptr_new_q,
    sdep_new,
    rel_wr,
    rel_sflight_new,
    rel_sph,
    rel_sch,
    ws_wr,
    ws_kind_q,
    ws_node_q,
    ws_hr_q,
    ws_cfg_q,
    ws_commit_q,
    scfg_rd,
    sflight_rd,
    sph_rd,
    sch_rd,
    sphx_rd,
    schx_rd,
    sdef_rd,
    sptr_rd,
    sdep_rd,
    sflightx_rd,
    rel_act_sdep,
    spen_rd,
    spen_q_rd,
    copy_ph_wr_en,
    copy_ch_wr_en,
    copy_hr_wr_addr,
    copy_ph_wr_data,
    copy_ch_wr_sign,
    copy_flight_wr_en,
    copy_flight_wr_addr,
    copy_flight_wr_sum,
    copy_dep_wr_en,
    copy_dep_wr_addr,
    copy_dep_wr_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer FLIGHT_W = 30;
  localparam integer DEF_W    = DEFICIT_W + 1;
  localparam [25:0]  SCFG_RESET = 26'h0040000;

  input  wire                 clk;
  input  wire                 phase;
  input  wire                 init_active;
  input  wire [SUB_IDX_W-1:0] init_sub;

  // Read addresses
  input  wire                 pick_rd;
  input  wire [SUB_IDX_W-1:0] head_sub;
  input  wire [SUB_IDX_W-1:0] head_q;
  input  wire [SUB_IDX_W-1:0] rd_sub;
  input  wire                 rel_rd;
  input  wire [SUB_IDX_W-1:0] rel_sub;
  input  wire [SUB_IDX_W-1:0] wr_rel_sub;
  input  wire                 aux_rd_en;
  input  wire [SUB_IDX_W-1:0] aux_sub;
  input  wire                 ws_valid;
  input  wire [SUB_IDX_W-1:0] ws_sub;
  input  wire                 wq_valid;
  input  wire [SUB_IDX_W-1:0] wq_sub;

  // Table and activation writes
  input  wire                 scfg_wr_valid;
  input  wire [SUB_IDX_W-1:0] scfg_wr_sub;
  input  wire [25:0]          scfg_wr_data;

  // Pick writes
  input  wire                 pick_moved;
  input  wire [FLIGHT_W-1:0]  sflight_new;
  input  wire                 sdef_wr;
  input  wire [DEF_W-1:0]     sdef_new;
  input  wire                 sptr_wr_q;
  input  wire [5:0]           sptr_new_q;
  input  wire [33:0]          sdep_new;

  // Release and wake-up writes
  input  wire                 rel_wr;
  input  wire [FLIGHT_W-1:0]  rel_sflight_new;
  input  wire [HR_W-1:0]      rel_sph;
  input  wire [HR_W-1:0]      rel_sch;
  input  wire                 ws_wr;
  input  wire                 ws_kind_q;
  input  wire [SUB_IDX_W-1:0] ws_node_q;
  input  wire [HR_W-1:0]      ws_hr_q;
  input  wire                 ws_cfg_q;
  input  wire [HR_W-1:0]      ws_commit_q;

  // Read data
  output wire [25:0]          scfg_rd;
  output wire [FLIGHT_W-1:0]  sflight_rd;
  output wire [HR_W-1:0]      sph_rd;
  output wire [HR_W-1:0]      sch_rd;
  output wire [HR_W-1:0]      sphx_rd;
  output wire [HR_W-1:0]      schx_rd;
  output wire [DEF_W-1:0]     sdef_rd;
  output wire [5:0]           sptr_rd;
  output wire [33:0]          sdep_rd;
  output wire [FLIGHT_W-1:0]  sflightx_rd;
  output wire [33:0]          rel_act_sdep;
  output wire                 spen_rd;
  output wire                 spen_q_rd;

  // Writes of the subscriber state that the second activation reads
  output wire                 copy_ph_wr_en;
  output wire                 copy_ch_wr_en;
  output wire [SUB_IDX_W-1:0] copy_hr_wr_addr;
  output wire [25:0]          copy_ph_wr_data;
  output wire                 copy_ch_wr_sign;
  output wire                 copy_flight_wr_en;
  output wire [SUB_IDX_W-1:0] copy_flight_wr_addr;
  output wire [21:0]          copy_flight_wr_sum;
  output wire                 copy_dep_wr_en;
  output wire [SUB_IDX_W-1:0] copy_dep_wr_addr;
  output wire [33:0]          copy_dep_wr_data;

  // Flight sums: pick in phase 1, release in phase 0
  wire                sfl_wr_en   = init_active || (phase ? pick_moved : rel_wr);
  wire [SUB_IDX_W-1:0] sfl_wr_addr = init_active ? init_sub : (phase ? head_q : wr_rel_sub);
  wire [FLIGHT_W-1:0] sfl_wr_data = init_active ? {FLIGHT_W{1'b0}} :
                                    (phase ? sflight_new : rel_sflight_new);

  // Headrooms: release in phase 0, wake-up or configuration in phase 1
  wire                 sph_wr_en   = init_active ||
                                     (phase ? (ws_wr && (ws_kind_q == WAKE_PEAK || ws_cfg_q)) :
                                              rel_wr);
  wire                 sch_wr_en   = init_active ||
                                     (phase ? (ws_wr && (ws_kind_q != WAKE_PEAK || ws_cfg_q)) :
                                              rel_wr);
  wire [SUB_IDX_W-1:0] sh_wr_addr  = init_active ? init_sub :
                                     (phase ? ws_node_q : wr_rel_sub);
  wire [HR_W-1:0]      sph_wr_data = init_active ? {HR_W{1'b0}} :
                                     (phase ? ws_hr_q : rel_sph);
  wire [HR_W-1:0]      sch_wr_data = init_active ? {HR_W{1'b1}} :
                                     (phase ? (ws_cfg_q ? ws_commit_q : ws_hr_q) : rel_sch);

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(26)) u_scfg (
      .clk    (clk),
      .rd_en  (pick_rd || (phase && aux_rd_en)),
      .rd_addr(phase ? aux_sub : head_sub),
      .rd_data(scfg_rd),
      .wr_en  (init_active || (!phase && scfg_wr_valid)),
      .wr_addr(init_active ? init_sub : scfg_wr_sub),
      .wr_data(init_active ? SCFG_RESET : scfg_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(FLIGHT_W)) u_sflight (
      .clk    (clk),
      .rd_en  (pick_rd || rel_rd),
      .rd_addr(rd_sub),
      .rd_data(sflight_rd),
      .wr_en  (sfl_wr_en),
      .wr_addr(sfl_wr_addr),
      .wr_data(sfl_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(FLIGHT_W)) u_sflight_copy (
      .clk    (clk),
      .rd_en  ((!phase && ws_valid) || (phase && aux_rd_en)),
      .rd_addr(phase ? aux_sub : ws_sub),
      .rd_data(sflightx_rd),
      .wr_en  (sfl_wr_en),
      .wr_addr(sfl_wr_addr),
      .wr_data(sfl_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(HR_W)) u_sph (
      .clk    (clk),
      .rd_en  (pick_rd || rel_rd),
      .rd_addr(rd_sub),
      .rd_data(sph_rd),
      .wr_en  (sph_wr_en),
      .wr_addr(sh_wr_addr),
      .wr_data(sph_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(HR_W)) u_sch (
      .clk    (clk),
      .rd_en  (pick_rd || rel_rd),
      .rd_addr(rd_sub),
      .rd_data(sch_rd),
      .wr_en  (sch_wr_en),
      .wr_addr(sh_wr_addr),
      .wr_data(sch_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(HR_W)) u_sph_copy (
      .clk    (clk),
      .rd_en  ((!phase && ws_valid) || (phase && aux_rd_en)),
      .rd_addr(phase ? aux_sub : ws_sub),
      .rd_data(sphx_rd),
      .wr_en  (sph_wr_en),
      .wr_addr(sh_wr_addr),
      .wr_data(sph_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(HR_W)) u_sch_copy (
      .clk    (clk),
      .rd_en  ((!phase && ws_valid) || (phase && aux_rd_en)),
      .rd_addr(phase ? aux_sub : ws_sub),
      .rd_data(schx_rd),
      .wr_en  (sch_wr_en),
      .wr_addr(sh_wr_addr),
      .wr_data(sch_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(DEF_W)) u_sdef (
      .clk    (clk),
      .rd_en  (pick_rd),
      .rd_addr(head_sub),
      .rd_data(sdef_rd),
      .wr_en  (init_active || (phase && sdef_wr)),
      .wr_addr(init_active ? init_sub : head_q),
      .wr_data(init_active ? {1'b1, {DEFICIT_W{1'b0}}} : sdef_new)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(6)) u_sptr (
      .clk    (clk),
      .rd_en  (pick_rd),
      .rd_addr(head_sub),
      .rd_data(sptr_rd),
      .wr_en  (init_active || sptr_wr_q),
      .wr_addr(init_active ? init_sub : head_q),
      .wr_data(init_active ? 6'd0 : sptr_new_q)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(34)) u_sdep (
      .clk    (clk),
      .rd_en  (pick_rd || (phase && aux_rd_en)),
      .rd_addr(phase ? aux_sub : head_sub),
      .rd_data(sdep_rd),
      .wr_en  (init_active || (phase && pick_moved)),
      .wr_addr(init_active ? init_sub : head_q),
      .wr_data(init_active ? 34'd0 : sdep_new)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(34)) u_sdep_copy (
      .clk    (clk),
      .rd_en  (rel_rd),
      .rd_addr(rel_sub),
      .rd_data(rel_act_sdep),
      .wr_en  (init_active || (phase && pick_moved)),
      .wr_addr(init_active ? init_sub : head_q),
      .wr_data(init_active ? 34'd0 : sdep_new)
  );

  // Priority enable copies for the express queue and the activation filter
  wire spen_wr_en = init_active || (!phase && scfg_wr_valid);
  wire [SUB_IDX_W-1:0] spen_wr_addr = init_active ? init_sub : scfg_wr_sub;
  wire spen_wr_data = !init_active && scfg_wr_data[8];

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(1)) u_spen (
      .clk    (clk),
      .rd_en  (rel_rd || (!phase && ws_valid)),
      .rd_addr(phase ? rel_sub : ws_sub),
      .rd_data(spen_rd),
      .wr_en  (spen_wr_en),
      .wr_addr(spen_wr_addr),
      .wr_data(spen_wr_data)
  );

  etm_sch_ram #(.DEPTH(NUM_SUBSCRIBERS), .WIDTH(1)) u_spen_q (
      .clk    (clk),
      .rd_en  (!phase && wq_valid),
      .rd_addr(wq_sub),
      .rd_data(spen_q_rd),
      .wr_en  (spen_wr_en),
      .wr_addr(spen_wr_addr),
      .wr_data(spen_wr_data)
  );

  assign copy_ph_wr_en       = sph_wr_en;
  assign copy_ch_wr_en       = sch_wr_en;
  assign copy_hr_wr_addr     = sh_wr_addr;
  assign copy_ph_wr_data     = sph_wr_data;
  assign copy_ch_wr_sign     = sch_wr_data[HR_W-1];
  assign copy_flight_wr_en   = sfl_wr_en;
  assign copy_flight_wr_addr = sfl_wr_addr;
  assign copy_flight_wr_sum  = sfl_wr_data[21:0];
  assign copy_dep_wr_en      = init_active || (phase && pick_moved);
  assign copy_dep_wr_addr    = init_active ? init_sub : head_q;
  assign copy_dep_wr_data    = init_active ? 34'd0 : sdep_new;

endmodule
