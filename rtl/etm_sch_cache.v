// ============================================================================
// etm_sch_cache.v : head-length cache, cache-tail and refill
// ============================================================================

module etm_sch_cache (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   phase,

    // Table initialization
    input  wire                                   init_active,
    // Subscriber buses are 14 bits wide and smaller builds use the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            init_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Length notices and refill reads
    input  wire                                   len_valid,
    input  wire [15:0]                            len_queue,
    input  wire [15:0]                            len_desc,
    input  wire [13:0]                            len_len,
    output wire                                   refill_valid,
    output wire [15:0]                            refill_queue,
    output wire [15:0]                            refill_desc,
    output wire                                   refill_chain,
    input  wire                                   fill_valid,
    input  wire [15:0]                            fill_queue,
    input  wire [15:0]                            fill_next,
    input  wire [13:0]                            fill_len,

    // Refill check after a pick
    input  wire                                   check_valid,
    input  wire [15:0]                            check_queue,
    output wire                                   check_full,

    // Pick side: append state and lengths of every class (phase 0 read)
    input  wire                                   pick_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            pick_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [8*39-1:0]                        pick_append,
    output wire [8*4*14-1:0]                      pick_len,
    output reg  [7:0]                             pick_reading,

    // Read pointer written by the pick (phase 1), forwarded to the append side
    input  wire                                   pick_wr_valid,
    input  wire [15:0]                            pick_wr_queue,
    input  wire [2:0]                             pick_wr_rptr,

    // New servable backlog
    input  wire                                   hold,
    output reg                                    act_valid,
    output reg  [13:0]                            act_sub,
    output reg                                    act_class0,
    output reg                                    act_fill,

    // Arrival counts for the activation and table guard (phase 1 read)
    input  wire                                   arr_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]                            arr_rd_sub,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [33:0]                            arr_rd_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer QPS      = QUEUES_PER_SUBSCRIBER;
  localparam integer APPEND_W = 39;
  localparam integer ARR_W    = 34;
  localparam integer CACHE_DEPTH = 4;

  // Append word fields
  localparam integer AP_WPTR_LSB  = 0;
  localparam integer AP_UNC_LSB   = 3;
  localparam integer AP_TAIL_LSB  = 20;
  localparam integer AP_OWED_LSB  = 36;

  localparam [1:0] OP_NOTICE = 2'd0;
  localparam [1:0] OP_FILL   = 2'd1;
  localparam [1:0] OP_CHECK  = 2'd2;

  // ==========================================================================
  // Input arbitration
  // ==========================================================================
  // Notices are taken in the cycle they arrive. They come at most once per
  // slot and the append side runs one operation per cycle, so a notice never
  // waits and none can be lost. Fills come next and wait only while their
  // activation queue is busy. Checks take the cycles left and wait for
  // request room. The request FIFO drains only as fills return, and the
  // fills in flight fit in its spare entries, so fills do not wait for
  // request room.
  wire        fill_empty;
  wire [45:0] fill_data;
  wire        check_empty;
  wire [15:0] check_data;
  wire        req_empty;
  wire [34:0] req_data;
  wire [5:0]  req_count;
  wire [4:0]  check_count;

  reg         op_valid;
  reg  [1:0]  op_kind;
  reg  [45:0] op_data;
  reg         req_push;
  reg  [34:0] req_push_data;
  reg         req_sent;
  reg         burst_on;
  reg  [15:0] burst_queue;
  reg  [2:0]  burst_left;

  // A check goes ahead of fills while no refill read is waiting, because a
  // read slot left idle is lost for good.
  wire req_room    = (req_count < 6'd6);
  wire any_note    = len_valid;
  wire chk_urgent  = !check_empty && req_empty && !burst_on && req_room;
  wire fill_go     = !hold && !any_note && !chk_urgent;
  wire fill_direct = fill_go && fill_empty && fill_valid;
  wire take_fill   = fill_go && !fill_empty;
  wire any_fill    = fill_direct || take_fill;
  wire take_chk    = req_room && !any_note && !any_fill && !check_empty;

  // A refill read is issued only while its answer has room in the fill FIFO,
  // so answers are never lost when the append side is held.
  reg  [2:0] fill_owed;
  wire [2:0] fill_count;
  wire req_pop     = (burst_on || !req_empty) && !req_sent &&
                     ({1'b0, fill_owed} + {1'b0, fill_count} < 4'd4);

  /* verilator lint_off PINCONNECTEMPTY */
  etm_fifo #(
      .DEPTH(4),
      .WIDTH(46)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill_valid && !fill_direct),
      .push_data({fill_queue, fill_next, fill_len}),
      .pop      (take_fill),
      .pop_data (fill_data),
      .empty    (fill_empty),
      .full     (),
      .count    (fill_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Refill checks: a pick posts one per queue and duplicates are merged.
  // Checks may wait long beside a notice and a fill in every slot, and most
  // are then taken over by the notice or fill of their own queue.
  localparam integer CHECK_SLOTS = 16;

  reg  [CHECK_SLOTS-1:0] check_busy;
  reg  [15:0]            check_slot[0:CHECK_SLOTS-1];
  reg  [3:0]             check_head;
  reg  [3:0]             check_free;
  reg  [4:0]             check_sum;
  reg         check_hit;
  integer     j;

  always @(*) begin
    check_hit  = 1'b0;
    check_head = 4'd0;
    check_free = 4'd0;
    check_sum  = 5'd0;
    for (j = CHECK_SLOTS - 1; j >= 0; j = j - 1) begin
      check_sum = check_sum + {4'd0, check_busy[j]};
      if (check_busy[j] && check_slot[j] == check_queue) begin
        check_hit = 1'b1;
      end
      if (check_busy[j]) begin
        check_head = j[3:0];
      end else begin
        check_free = j[3:0];
      end
    end
  end

  assign check_empty = (check_busy == {CHECK_SLOTS{1'b0}});
  assign check_data  = check_slot[check_head];
  assign check_count = check_sum;

  // A notice or fill of a queue does the work of its pending check, because
  // every operation ends with the refill decision.
  wire        merge_valid = any_note || any_fill;
  wire [15:0] merge_queue = any_note  ? len_queue :
                            take_fill ? fill_data[45:30] : fill_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy <= {CHECK_SLOTS{1'b0}};
      for (j = 0; j < CHECK_SLOTS; j = j + 1) begin
        check_slot[j] <= 16'd0;
      end
    end else begin
      if (take_chk) begin
        check_busy[check_head] <= 1'b0;
      end
      for (j = 0; j < CHECK_SLOTS; j = j + 1) begin
        if (merge_valid && check_slot[j] == merge_queue) begin
          check_busy[j] <= 1'b0;
        end
      end
      if (check_valid && !check_hit && check_count != CHECK_SLOTS[4:0] &&
          !(merge_valid && check_queue == merge_queue)) begin
        check_busy[check_free] <= 1'b1;
        check_slot[check_free] <= check_queue;
      end
    end
  end

  // Refill bursts: the first read names the cache-tail, the others chain on
  // the successor of the read before, so they leave back to back. While the
  // last read sent belongs to a queue, later refills of that queue extend the
  // chain instead of waiting for the answers.
  wire        req_load = req_pop && !burst_on;
  reg         last_valid;
  reg  [15:0] last_queue;
  reg         extend;
  reg  [2:0]  extend_count;
  reg         chain_break;
  wire [15:0] extend_queue = op_data[45:30];
  wire        chain_live   = burst_on ? (burst_queue == extend_queue) :
                                        (last_valid && last_queue == extend_queue && !req_load);
  wire [2:0]  burst_taken  = burst_left - {2'd0, req_pop && burst_on};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_on    <= 1'b0;
      burst_queue <= 16'd0;
      burst_left  <= 3'd0;
      last_valid  <= 1'b0;
      last_queue  <= 16'd0;
    end else begin
      if (extend) begin
        burst_on    <= 1'b1;
        burst_queue <= extend_queue;
        burst_left  <= (burst_on ? burst_taken : 3'd0) + extend_count;
      end else if (req_pop) begin
        if (!burst_on) begin
          burst_on    <= (req_data[2:0] > 3'd1);
          burst_queue <= req_data[34:19];
          burst_left  <= req_data[2:0] - 3'd1;
        end else begin
          burst_on   <= (burst_left > 3'd1);
          burst_left <= burst_left - 3'd1;
        end
      end
      if (req_pop) begin
        last_valid <= 1'b1;
        last_queue <= refill_queue;
      end else if (chain_break) begin
        last_valid <= 1'b0;
      end
    end
  end

  // Reads sent and not yet appended, oldest first. The answer to the oldest
  // is the next fill, because the store answers in order. A class of the
  // picked subscriber with such a read has already sent the read of its
  // cache-tail link, so the pick may take the cache-tail entry.
  localparam integer READ_SLOTS = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [2:0] read_class(input [15:0] queue);
    if (CLASS_IDX_W > 0) begin
      read_class = queue[2:0] & (QUEUES_PER_SUBSCRIBER[2:0] - 3'd1);
    end else begin
      read_class = 3'd0;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [READ_SLOTS-1:0] read_busy;
  reg  [15:0]           read_queue[0:READ_SLOTS-1];
  reg  [2:0]            read_wr_ptr;
  reg  [2:0]            read_rd_ptr;
  wire                  read_done = op_valid && (op_kind == OP_FILL);
  integer               r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy   <= {READ_SLOTS{1'b0}};
      read_wr_ptr <= 3'd0;
      read_rd_ptr <= 3'd0;
      for (r = 0; r < READ_SLOTS; r = r + 1) begin
        read_queue[r] <= 16'd0;
      end
    end else begin
      if (read_done) begin
        read_busy[read_rd_ptr] <= 1'b0;
        read_rd_ptr            <= read_rd_ptr + 3'd1;
      end
      if (req_pop) begin
        read_busy[read_wr_ptr]  <= 1'b1;
        read_queue[read_wr_ptr] <= refill_queue;
        read_wr_ptr             <= read_wr_ptr + 3'd1;
      end
    end
  end

  reg [SUB_IDX_W-1:0] pick_sub_q;

  always @(posedge clk) begin
    if (pick_rd_en) begin
      pick_sub_q <= pick_rd_sub[SUB_IDX_W-1:0];
    end
  end

  always @(*) begin
    pick_reading = 8'd0;
    for (r = 0; r < READ_SLOTS; r = r + 1) begin
      if (read_busy[r] && read_queue[r][QUEUE_IDX_W-1-:SUB_IDX_W] == pick_sub_q) begin
        pick_reading[read_class(read_queue[r])] = 1'b1;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  etm_fifo #(
      .DEPTH(32),
      .WIDTH(35)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_push),
      .push_data(req_push_data),
      .pop      (req_load),
      .pop_data (req_data),
      .empty    (req_empty),
      .full     (),
      .count    (req_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Picks stop early enough that the check of the pick in flight and the
  // requests of every queue already short of lengths still find room: at
  // most one per check slot, one per read in flight and two for the picks
  // in flight, 29 entries in all.
  assign check_full   = (check_count >= CHECK_SLOTS[4:0] - 5'd2) || !req_room;

  assign refill_valid = req_pop;
  assign refill_chain = burst_on;

  // At most one refill read per slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sent  <= 1'b0;
      fill_owed <= 3'd0;
    end else begin
      req_sent  <= req_pop;
      fill_owed <= fill_owed + {2'd0, req_pop} - {2'd0, fill_valid};
    end
  end
  assign refill_queue = burst_on ? burst_queue : req_data[34:19];
  assign refill_desc  = req_data[18:3];

  // ==========================================================================
  // Operation issue (read cycle)
  // ==========================================================================
  wire [45:0] issue_data = any_note    ? {len_queue, len_desc, len_len} :
                           take_fill   ? fill_data :
                           fill_direct ? {fill_queue, fill_next, fill_len} : {check_data, 30'd0};
  wire [1:0]  issue_kind = any_note ? OP_NOTICE : any_fill ? OP_FILL : OP_CHECK;
  wire        issue      = any_note || any_fill || take_chk;

  wire [QUEUE_IDX_W-1:0] issue_queue = issue_data[30+:QUEUE_IDX_W];
  wire [SUB_IDX_W-1:0]   issue_sub   = issue_queue[QUEUE_IDX_W-1-:SUB_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_kind  <= OP_NOTICE;
    end else begin
      op_valid <= issue;
      op_kind  <= issue_kind;
    end
  end

  always @(posedge clk) begin
    op_data <= issue_data;
  end

  // ==========================================================================
  // RAMs, one bank per class indexed by subscriber
  // ==========================================================================
  // Port use per slot and bank, with the pick reading in phase 0 and writing
  // in phase 1 and the append side running one operation per cycle:
  //
  //   RAM          Reads                     Writes
  //   append       2 append operations       2 append operations
  //   append copy  1 pick                    2 append operations
  //   read pointer 2 append operations       1 pick
  //   lengths x4   1 pick                    2 append operations
  //   arrivals     2 notices                 2 notices
  //   arrival copy 1 activation or table     2 notices
  //
  // Every read-modify-write closes in one cycle through the forwarding RAM.
  wire [QUEUE_IDX_W-1:0] op_queue = op_data[30+:QUEUE_IDX_W];
  wire [SUB_IDX_W-1:0]   op_sub   = op_queue[QUEUE_IDX_W-1-:SUB_IDX_W];
  wire [CLASS_W-1:0]     op_class;
  wire [CLASS_W-1:0]     issue_class;

  generate
    if (CLASS_IDX_W > 0) begin : g_class
      assign op_class    = op_queue[CLASS_W-1:0];
      assign issue_class = issue_queue[CLASS_W-1:0];
    end else begin : g_single
      assign op_class    = 1'b0;
      assign issue_class = 1'b0;
    end
  endgenerate

  wire [APPEND_W-1:0] append_rd   [0:QPS-1];
  wire [2:0]          rptr_rd     [0:QPS-1];
  reg                 op_wr;
  reg  [APPEND_W-1:0] op_append;
  reg  [1:0]          op_slot;
  reg                 op_len_wr;
  reg  [13:0]         op_len;
  wire [ARR_W-1:0]    arr_op_rd;
  reg  [ARR_W-1:0]    arr_op_new;
  reg                 arr_op_wr;

  wire [SUB_IDX_W-1:0] pick_wr_sub = pick_wr_queue[QUEUE_IDX_W-1-:SUB_IDX_W];
  wire [CLASS_W-1:0]   pick_wr_class;

  generate
    if (CLASS_IDX_W > 0) begin : g_pick_class
      assign pick_wr_class = pick_wr_queue[CLASS_W-1:0];
    end else begin : g_pick_single
      assign pick_wr_class = 1'b0;
    end
  endgenerate

  genvar c;
  genvar e;
  generate
    for (c = 0; c < QPS; c = c + 1) begin : g_bank
      wire                 bank_op = op_wr && (op_class == c);
      wire                 wr_en   = init_active || bank_op;
      wire [SUB_IDX_W-1:0] wr_addr = init_active ? init_addr[SUB_IDX_W-1:0] : op_sub;
      wire [APPEND_W-1:0]  wr_data = init_active ? {APPEND_W{1'b0}} : op_append;

      etm_sch_ram #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(APPEND_W)
      ) u_append (
          .clk    (clk),
          .rd_en  (issue && issue_class == c),
          .rd_addr(issue_sub),
          .rd_data(append_rd[c]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );

      etm_sch_ram #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(APPEND_W)
      ) u_append_copy (
          .clk    (clk),
          .rd_en  (pick_rd_en),
          .rd_addr(pick_rd_sub[SUB_IDX_W-1:0]),
          .rd_data(pick_append[c*APPEND_W +: APPEND_W]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );

      etm_sch_ram #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(3)
      ) u_rptr (
          .clk    (clk),
          .rd_en  (issue && issue_class == c),
          .rd_addr(issue_sub),
          .rd_data(rptr_rd[c]),
          .wr_en  (init_active || (pick_wr_valid && pick_wr_class == c)),
          .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : pick_wr_sub),
          .wr_data(init_active ? 3'd0 : pick_wr_rptr)
      );

      for (e = 0; e < CACHE_DEPTH; e = e + 1) begin : g_entry
        etm_sch_ram #(
            .DEPTH(NUM_SUBSCRIBERS),
            .WIDTH(14)
        ) u_len (
            .clk    (clk),
            .rd_en  (pick_rd_en),
            .rd_addr(pick_rd_sub[SUB_IDX_W-1:0]),
            .rd_data(pick_len[(c*CACHE_DEPTH+e)*14 +: 14]),
            .wr_en  (op_len_wr && (op_class == c) && (op_slot == e)),
            .wr_addr(op_sub),
            .wr_data(op_len)
        );
      end
    end
  endgenerate

  generate
    if (QPS < 8) begin : g_pad
      assign pick_append[8*APPEND_W-1:QPS*APPEND_W]          = {((8 - QPS) * APPEND_W) {1'b0}};
      assign pick_len[8*CACHE_DEPTH*14-1:QPS*CACHE_DEPTH*14] = {((8 - QPS) * CACHE_DEPTH * 14) {1'b0}};
    end
  endgenerate

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(issue_sub),
      .rd_data(arr_op_rd),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

  etm_sch_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(ARR_W)
  ) u_arrive_copy (
      .clk    (clk),
      .rd_en  (arr_rd_en),
      .rd_addr(arr_rd_sub[SUB_IDX_W-1:0]),
      .rd_data(arr_rd_data),
      .wr_en  (init_active || arr_op_wr),
      .wr_addr(init_active ? init_addr[SUB_IDX_W-1:0] : op_sub),
      .wr_data(init_active ? {ARR_W{1'b0}} : arr_op_new)
  );

  // ==========================================================================
  // Operation compute (write cycle)
  // ==========================================================================
  // An operation computing in phase 1 runs beside the pick of the same slot
  // and is ordered after it, so it takes the pick's new read pointer.
  wire [APPEND_W-1:0] cur;
  wire [2:0]          rptr_bank;

  // A single bank is named directly, because a one-bit class would index
  // past the end of it.
  generate
    if (QPS > 1) begin : g_op_bank
      assign cur       = append_rd[op_class];
      assign rptr_bank = rptr_rd[op_class];
    end else begin : g_op_one
      assign cur       = append_rd[0];
      assign rptr_bank = rptr_rd[0];
    end
  endgenerate

  wire                pick_hit = phase && pick_wr_valid && (pick_wr_queue == op_data[45:30]);
  wire [2:0]          rptr     = pick_hit ? pick_wr_rptr : rptr_bank;
  wire [2:0]          wptr     = cur[AP_WPTR_LSB+:3];
  wire [16:0]         uncached = cur[AP_UNC_LSB+:17];
  wire [15:0]         tail     = cur[AP_TAIL_LSB+:16];
  wire [2:0]          owed     = cur[AP_OWED_LSB+:3];
  wire [2:0]          occ      = wptr - rptr;

  reg        do_append;
  reg [2:0]  new_wptr;
  reg [16:0] new_unc;
  reg [15:0] new_tail;
  reg [2:0]  new_owed;
  reg [2:0]  new_occ;
  reg        want_refill;
  reg [2:0]  burst;
  reg [2:0]  room;
  reg [16:0] unasked;

  always @(*) begin
    do_append = 1'b0;
    new_unc   = uncached;
    new_tail  = tail;
    new_owed  = owed;
    case (op_kind)
      OP_NOTICE: begin
        if (uncached == 0 && occ < CACHE_DEPTH[2:0]) begin
          do_append = 1'b1;
          new_tail  = op_data[29:14];
        end else begin
          new_unc = uncached + 1'b1;
        end
      end
      OP_FILL: begin
        do_append = 1'b1;
        new_tail  = op_data[29:14];
        new_unc   = uncached - 1'b1;
        new_owed  = owed - 3'd1;
      end
      default: begin
      end
    endcase
    new_wptr    = wptr + {2'b00, do_append};
    new_occ     = occ + {2'b00, do_append};
    // Refill as many descriptors as are uncached and not yet asked for and
    // fit in the cache beside the reads already owed. They extend the live
    // chain of this queue, or start a new burst once every read is answered.
    room         = ({1'b0, new_occ} + {1'b0, new_owed} < {1'b0, CACHE_DEPTH[2:0]}) ?
                   (CACHE_DEPTH[2:0] - new_occ - new_owed) : 3'd0;
    unasked      = (new_unc > {14'd0, new_owed}) ? (new_unc - {14'd0, new_owed}) : 17'd0;
    burst        = (unasked < {14'd0, room}) ? unasked[2:0] : room;
    // A notice appended behind the last answer moves the cache-tail away
    // from the successor that a chained read would follow.
    chain_break  = op_valid && (op_kind == OP_NOTICE) && do_append &&
                   (op_data[45:30] == last_queue);
    extend       = op_valid && (burst != 0) && chain_live;
    extend_count = burst;
    want_refill  = (burst != 0) && !chain_live && (new_owed == 0);
    if (extend || want_refill) begin
      new_owed = new_owed + burst;
    end

    op_wr     = op_valid;
    op_append = {new_owed, new_tail, new_unc, new_wptr};
    op_slot   = wptr[1:0];
    op_len_wr = op_valid && do_append;
    op_len    = op_data[13:0];

    arr_op_wr  = op_valid && (op_kind == OP_NOTICE);
    arr_op_new = arr_op_rd;
    if (op_class == 0) begin
      arr_op_new[16:0] = arr_op_rd[16:0] + 1'b1;
    end else begin
      arr_op_new[33:17] = arr_op_rd[33:17] + 1'b1;
    end

    req_push      = op_valid && want_refill;
    req_push_data = {op_data[45:30], new_tail, burst};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid  <= 1'b0;
      act_sub    <= 14'd0;
      act_class0 <= 1'b0;
      act_fill   <= 1'b0;
    end else begin
      act_valid  <= op_valid && do_append && (occ == 0);
      act_sub    <= {{(14 - SUB_IDX_W) {1'b0}}, op_sub};
      act_class0 <= (op_class == 0);
      act_fill   <= (op_kind == OP_FILL);
    end
  end

endmodule
