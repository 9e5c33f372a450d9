// ============================================================================
// etm_qtb_chk.sv : queue chain, depth and slot checker
// ============================================================================

module etm_qtb_chk #(
    parameter integer NUM_Q    = 65536,
    parameter integer NUM_DESC = 65536
) (
    input wire        clk,
    input wire        rst_n,
    input wire        enq_in,
    input wire        deq_in,
    input wire        enq_step,
    input wire [15:0] enq_queue,
    input wire [15:0] enq_desc,
    input wire        enq_empty,
    input wire        link_valid,
    input wire [15:0] link_desc,
    input wire        deq_step,
    input wire [15:0] deq_queue,
    input wire [15:0] deq_head,
    input wire        depth_write,
    input wire [16:0] depth_value,
    input wire        enq_fifo_push,
    input wire        enq_fifo_full,
    input wire        deq_fifo_push,
    input wire        deq_fifo_full
);

  // Shadow chains built from the operations in the order the table applies them
  logic [16:0] depth[   NUM_Q];
  logic [15:0] head [   NUM_Q];
  logic [15:0] tail [   NUM_Q];
  logic [15:0] next [NUM_DESC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_Q; i++) depth[i] = 17'd0;
    end else begin
      if (enq_step) begin
        if ((depth[enq_queue] == 17'd0) != enq_empty)
          $error("queue %0d enqueue sees the wrong emptiness", enq_queue);
        if (depth[enq_queue] == 17'd0) begin
          head[enq_queue] = enq_desc;
        end else begin
          if (!link_valid || link_desc != tail[enq_queue])
            $error(
                "queue %0d linked behind %0d, tail is %0d", enq_queue, link_desc, tail[enq_queue]
            );
          next[tail[enq_queue]] = enq_desc;
        end
        tail[enq_queue]  = enq_desc;
        depth[enq_queue] = depth[enq_queue] + 17'd1;
        if (!depth_write || depth_value != depth[enq_queue])
          $error("queue %0d depth %0d, chain length %0d", enq_queue, depth_value, depth[enq_queue]);
      end
      if (deq_step) begin
        if (depth[deq_queue] == 17'd0) begin
          $error("dequeue of empty queue %0d", deq_queue);
        end else begin
          if (deq_head != head[deq_queue])
            $error(
                "queue %0d dequeues %0d, chain head is %0d", deq_queue, deq_head, head[deq_queue]
            );
          head[deq_queue]  = next[head[deq_queue]];
          depth[deq_queue] = depth[deq_queue] - 17'd1;
          if (!depth_write || depth_value != depth[deq_queue])
            $error(
                "queue %0d depth %0d, chain length %0d", deq_queue, depth_value, depth[deq_queue]
            );
        end
      end
    end
  end

  a_enq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_in |=> !enq_in)
  else $error("two enqueues in one slot");

  a_deq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) deq_in |=> !deq_in)
  else $error("two dequeues in one slot");

  a_enq_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(enq_fifo_push && enq_fifo_full))
  else $error("enqueue input FIFO overflow");

  a_deq_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(deq_fifo_push && deq_fifo_full))
  else $error("dequeue input FIFO overflow");

endmodule

bind etm_qtb etm_qtb_chk #(
    .NUM_Q   (NUM_QUEUES),
    .NUM_DESC(NUM_DESCRIPTORS)
) u_qtb_chk (
    .clk          (clk),
    .rst_n        (rst_n && !stop),
    .enq_in       (adm_qtb_valid),
    .deq_in       (sch_dec_valid),
    .enq_step     (e_valid_q),
    .enq_queue    (e_queue_q),
    .enq_desc     (e_desc_q),
    .enq_empty    (e_empty),
    .link_valid   (qtb_dsc_link_valid),
    .link_desc    (qtb_dsc_link_desc),
    .deq_step     (x_valid_q),
    .deq_queue    (x_queue),
    .deq_head     (x_head),
    .depth_write  (depth_wr_en),
    .depth_value  (depth_wr_data),
    .enq_fifo_push(adm_qtb_valid && !enq_bypass && !stop_q),
    .enq_fifo_full(enq_fifo_full),
    .deq_fifo_push(sch_dec_valid && !deq_bypass && !stop_q),
    .deq_fifo_full(deq_fifo_full)
);
