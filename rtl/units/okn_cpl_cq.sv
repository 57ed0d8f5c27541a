// Completion queue state, CQE build and the CQE write towards the host port.
module okn_cpl_cq
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 129,
    parameter int unsigned OUT_DEPTH  = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_all_quiesce,
    input logic       ctrl_all_clear,
    input logic       ctrl_all_qcfg_valid,
    // The broadcast carries submission queue fields that are not kept here.
    /* verilator lint_off UNUSEDSIGNAL */
    input queue_cfg_t ctrl_all_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // COMPLETIONS FROM THE JOIN
    input  logic                join_cq_early_valid,
    input  qid_t                join_cq_early_cqid,
    input  logic                join_cq_valid,
    input  logic                join_cq_firmware,
    input  cmd_tag_t            join_cq_tag,
    input  qid_t                join_cq_sqid,
    input  qid_t                join_cq_cqid,
    input  logic         [15:0] join_cq_cid,
    input  nvme_status_t        join_cq_status,
    input  logic         [31:0] join_cq_dw0,
    output logic                cq_join_drop,
    output logic                cq_join_sent,

    // QUEUE POINTERS
    input  qptr_t [NUM_QUEUES-1:0] parse_cpl_sq_head,
    input  qptr_t [NUM_QUEUES-1:0] arb_cpl_cq_head,
    output qptr_t [NUM_QUEUES-1:0] cpl_arb_cq_tail,

    // FIRMWARE RESULT
    output logic cpl_mbx_fw_result_valid,
    output logic cpl_mbx_fw_refused,

    // CQE WRITE
    output logic     cpl_wr_req_valid,
    input  logic     wr_cpl_req_ready,
    output wr_req_t  cpl_wr_req,
    output logic     cpl_wr_beat_valid,
    input  logic     wr_cpl_beat_ready,
    output wr_beat_t cpl_wr_beat,

    // INTERRUPTS
    output logic cpl_intr_cqe_valid,
    output vec_t cpl_intr_cqe_vector
);

  localparam int unsigned CQE_W = $bits(nvme_cqe_t);
  localparam int unsigned HALF_STRB_W = AXI_STRB_W / 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LOW_ADD_W = 32;
  localparam int unsigned BASE_LOW_W = LOW_ADD_W - PAGE_SHIFT;
  localparam int unsigned BASE_HIGH_W = PAGE_NUM_W - BASE_LOW_W;
  localparam int unsigned CQE_SHIFT = $clog2(CQE_BYTES);

  typedef struct packed {
    wr_req_t   req;
    nvme_cqe_t cqe;
    logic      upper_half;
    qid_t      cq;
    qptr_t     next_tail;
    vec_t      vector;
    logic      ien;
  } cqe_out_t;

  typedef struct packed {
    page_num_t base_page;
    vec_t      vector;
    logic      ien;
  } cq_setup_t;

  typedef struct packed {
    qptr_t tail;
    logic  phase;
  } cq_tail_t;

  // QUEUE STATE
  logic      [ NUM_QUEUES-1:0] enabled_q;
  logic      [ NUM_QUEUES-1:0] fresh_q;  // counts as tail 0, phase 1
  qptr_t     [ NUM_QUEUES-1:0] tail_q;
  logic                        cq_create;
  logic                        cq_delete;

  // SIZE AND TAIL READ A CYCLE AHEAD
  qptr_t                       size_read;
  cq_tail_t                    tail_read;
  cq_tail_t                    tail_write;
  logic                        size_forward_q;
  qptr_t                       size_forward_value_q;
  logic                        tail_forward_q;
  cq_tail_t                    tail_forward_value_q;

  // SLOT ALLOCATION
  qptr_t                       alloc_size;
  qptr_t                       alloc_tail;
  logic                        alloc_phase;
  logic                        alloc_wrap;
  qptr_t                       alloc_next_tail;
  // Room on any CQ is read by the checker only. The refusal needs the admin CQ's alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        alloc_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        alloc_admin_full;
  logic                        alloc_refuse;
  logic                        alloc_take;
  cq_setup_t                   setup_write;
  cq_setup_t                   setup_s4;

  // BUILD STAGES
  logic                        build_valid_s4;
  nvme_cqe_t                   cqe_s4;
  cmd_tag_t                    tag_s4;
  qid_t                        cq_s4;
  qptr_t                       tail_s4;
  qptr_t                       next_tail_s4;
  logic                        fw_result_valid_s4;
  logic                        fw_refused_s4;
  logic      [  LOW_ADD_W-1:0] addr_low;
  logic                        addr_carry;
  logic                        build_valid_s5;
  cqe_out_t                    out_s5;
  logic      [  LOW_ADD_W-1:0] addr_low_s5;
  logic                        addr_carry_s5;
  logic      [BASE_HIGH_W-1:0] base_high_s5;
  cqe_out_t                    out_push;

  // OUTPUT
  logic                        out_valid;
  cqe_out_t                    out_head;
  // Room is reserved before a completion enters, so these are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        out_push_ready;
  logic      [  OUT_CNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        aw_offer;
  logic                        aw_fire;
  logic                        presented_q;
  wr_beat_t                    beat_push;
  logic                        beat_push_ready;

  // QUEUE CONFIGURATION
  assign cq_create = ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.op == QOP_CREATE);
  assign cq_delete = ctrl_all_qcfg_valid && ctrl_all_qcfg.is_cq && (ctrl_all_qcfg.op == QOP_DELETE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else if (ctrl_all_clear) begin
      enabled_q <= '0;
    end else if (cq_create || cq_delete) begin
      enabled_q[ctrl_all_qcfg.qid] <= cq_create;
    end
  end

  // Base page, vector and interrupt enable are read by the slot stage and used a cycle later.
  assign setup_write.base_page = ctrl_all_qcfg.base_page;
  assign setup_write.vector = ctrl_all_qcfg.vector;
  assign setup_write.ien = ctrl_all_qcfg.ien;

  okn_ram_1r1w #(
      .WIDTH($bits(cq_setup_t)),
      .DEPTH(NUM_QUEUES)
  ) u_setup_ram (
      .clk    (clk),
      .wr_en  (cq_create),
      .wr_addr(ctrl_all_qcfg.qid),
      .wr_data(setup_write),
      .rd_en  (join_cq_valid),
      .rd_addr(join_cq_cqid),
      .rd_data(setup_s4)
  );

  // SIZE AND TAIL READ A CYCLE AHEAD
  // Both RAMs are read in the status stage, at the CQ the context RAM returns. The slot stage
  // one ahead may write the same tail in that cycle and a CREATE may write the same size, and
  // the RAM then returns the old word, so those writes are kept for the next cycle.
  okn_ram_1r1w #(
      .WIDTH($bits(qptr_t)),
      .DEPTH(NUM_QUEUES)
  ) u_size_ram (
      .clk    (clk),
      .wr_en  (cq_create),
      .wr_addr(ctrl_all_qcfg.qid),
      .wr_data(ctrl_all_qcfg.size),
      .rd_en  (join_cq_early_valid),
      .rd_addr(join_cq_early_cqid),
      .rd_data(size_read)
  );

  okn_ram_1r1w #(
      .WIDTH($bits(cq_tail_t)),
      .DEPTH(NUM_QUEUES)
  ) u_tail_ram (
      .clk    (clk),
      .wr_en  (alloc_take),
      .wr_addr(join_cq_cqid),
      .wr_data(tail_write),
      .rd_en  (join_cq_early_valid),
      .rd_addr(join_cq_early_cqid),
      .rd_data(tail_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_forward_q <= 1'b0;
      tail_forward_q <= 1'b0;
    end else if (join_cq_early_valid) begin
      size_forward_q <= cq_create && (ctrl_all_qcfg.qid == join_cq_early_cqid);
      tail_forward_q <= alloc_take && (join_cq_cqid == join_cq_early_cqid);
    end
  end

  always_ff @(posedge clk) begin
    if (join_cq_early_valid) begin
      size_forward_value_q <= ctrl_all_qcfg.size;
      tail_forward_value_q <= tail_write;
    end
  end

  // SLOT ALLOCATION
  // The slot is taken here, and the next tail written back, in the stage that uses the tail.
  // A fresh CQ starts at tail 0 and phase 1 whatever its tail RAM holds.
  assign alloc_size = size_forward_q ? size_forward_value_q : size_read;

  always_comb begin
    alloc_tail  = tail_read.tail;
    alloc_phase = tail_read.phase;
    if (fresh_q[join_cq_cqid]) begin
      alloc_tail  = '0;
      alloc_phase = 1'b1;
    end else if (tail_forward_q) begin
      alloc_tail  = tail_forward_value_q.tail;
      alloc_phase = tail_forward_value_q.phase;
    end
  end

  assign alloc_wrap = (alloc_tail == alloc_size);
  assign alloc_next_tail = alloc_wrap ? '0 : alloc_tail + 1'b1;
  assign alloc_full = (alloc_next_tail == arb_cpl_cq_head[join_cq_cqid]);
  assign alloc_admin_full = (alloc_next_tail == arb_cpl_cq_head[0]);
  assign tail_write.tail = alloc_next_tail;
  assign tail_write.phase = alloc_phase ^ alloc_wrap;

  // Firmware completions to a full admin queue or to a queue that is gone are handed back.
  assign alloc_refuse = join_cq_firmware && (!enabled_q[join_cq_cqid]
      || (alloc_admin_full && (join_cq_cqid == '0)));
  assign alloc_take = join_cq_valid && !alloc_refuse;
  assign cq_join_drop = join_cq_valid && alloc_refuse;

  // A CREATE wins over a slot taken on the same CQ in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '1;
    end else if (ctrl_all_clear) begin
      fresh_q <= '1;
    end else if (alloc_take || cq_create) begin
      if (alloc_take) begin
        fresh_q[join_cq_cqid] <= 1'b0;
      end
      if (cq_create) begin
        fresh_q[ctrl_all_qcfg.qid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_s4     <= 1'b0;
      fw_result_valid_s4 <= 1'b0;
    end else if (ctrl_all_clear) begin
      build_valid_s4     <= 1'b0;
      fw_result_valid_s4 <= 1'b0;
    end else begin
      build_valid_s4     <= alloc_take;
      fw_result_valid_s4 <= join_cq_valid && join_cq_firmware;
    end
  end

  always_ff @(posedge clk) begin
    if (join_cq_valid) begin
      cqe_s4.status   <= join_cq_status;
      cqe_s4.phase    <= alloc_phase;
      cqe_s4.cid      <= join_cq_cid;
      cqe_s4.sqid     <= 16'(join_cq_sqid);
      cqe_s4.sqhd     <= 16'(parse_cpl_sq_head[join_cq_sqid]);
      cqe_s4.rsvd_dw1 <= '0;
      cqe_s4.dw0      <= join_cq_dw0;
      tag_s4          <= join_cq_tag;
      cq_s4           <= join_cq_cqid;
      tail_s4         <= alloc_tail;
      next_tail_s4    <= alloc_next_tail;
      fw_refused_s4   <= alloc_refuse;
    end
  end

  assign cpl_mbx_fw_result_valid = fw_result_valid_s4;
  assign cpl_mbx_fw_refused = fw_refused_s4;

  // CQE ADDRESS
  // base + tail * 16 is split at bit 32 so each stage holds one 32-bit add.
  assign {addr_carry, addr_low} = {1'b0, setup_s4.base_page[BASE_LOW_W-1:0], PAGE_SHIFT'(0)}
      + (LOW_ADD_W + 1)'({tail_s4, CQE_SHIFT'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_s5 <= 1'b0;
    end else if (ctrl_all_clear) begin
      build_valid_s5 <= 1'b0;
    end else begin
      build_valid_s5 <= build_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (build_valid_s4) begin
      out_s5.req.addr   <= '0;
      out_s5.req.len    <= '0;
      out_s5.req.awid   <= setup_s4.vector[AWID_W-1:0];
      out_s5.req.tag    <= tag_s4;
      out_s5.cqe        <= cqe_s4;
      out_s5.upper_half <= tail_s4[0];
      out_s5.cq         <= cq_s4;
      out_s5.next_tail  <= next_tail_s4;
      out_s5.vector     <= setup_s4.vector;
      out_s5.ien        <= setup_s4.ien;
      addr_low_s5       <= addr_low;
      addr_carry_s5     <= addr_carry;
      base_high_s5      <= setup_s4.base_page[PAGE_NUM_W-1:BASE_LOW_W];
    end
  end

  always_comb begin
    out_push = out_s5;
    out_push.req.addr = {base_high_s5 + BASE_HIGH_W'(addr_carry_s5), addr_low_s5};
  end

  // OUTPUT QUEUE
  okn_fifo #(
      .WIDTH($bits(cqe_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(build_valid_s5),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (out_valid),
      .pop_ready (aw_fire),
      .pop_data  (out_head),
      .count     (out_count)
  );

  // A CQE is not offered once quiesce is up, but one already offered stays until taken.
  assign aw_offer = out_valid && beat_push_ready && (!ctrl_all_quiesce || presented_q);
  assign cpl_wr_req_valid = aw_offer;
  assign cpl_wr_req = out_head.req;
  assign aw_fire = aw_offer && wr_cpl_req_ready;
  assign cq_join_sent = aw_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= aw_offer && !wr_cpl_req_ready;
    end
  end

  // CQE BEAT
  always_comb begin
    beat_push.last = 1'b1;
    if (out_head.upper_half) begin
      beat_push.data = {out_head.cqe, CQE_W'(0)};
      beat_push.strb = {{HALF_STRB_W{1'b1}}, HALF_STRB_W'(0)};
    end else begin
      beat_push.data = {CQE_W'(0), out_head.cqe};
      beat_push.strb = {HALF_STRB_W'(0), {HALF_STRB_W{1'b1}}};
    end
  end

  // Two beats are held, the head in its own register so that the W port is driven from flops.
  logic     beat_head_valid_q;
  wr_beat_t beat_head_q;
  logic     beat_spare_valid_q;
  wr_beat_t beat_spare_q;
  logic     beat_pop;
  logic     beat_to_head;

  assign beat_push_ready = !beat_spare_valid_q;
  assign beat_pop = beat_head_valid_q && wr_cpl_beat_ready;
  assign beat_to_head = !beat_head_valid_q || (beat_pop && !beat_spare_valid_q);
  assign cpl_wr_beat_valid = beat_head_valid_q;
  assign cpl_wr_beat = beat_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_head_valid_q  <= 1'b0;
      beat_spare_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      beat_head_valid_q  <= 1'b0;
      beat_spare_valid_q <= 1'b0;
    end else begin
      if (beat_pop || aw_fire) begin
        beat_head_valid_q <= beat_spare_valid_q || aw_fire || (beat_head_valid_q && !beat_pop);
      end
      if (beat_pop || aw_fire) begin
        beat_spare_valid_q <= aw_fire ? !beat_to_head : (beat_spare_valid_q && !beat_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop && beat_spare_valid_q) beat_head_q <= beat_spare_q;
    else if (aw_fire && beat_to_head) beat_head_q <= beat_push;
    if (aw_fire && !beat_to_head) beat_spare_q <= beat_push;
  end

  // COMMITTED TAIL AND INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (ctrl_all_clear) begin
      tail_q <= '0;
    end else begin
      if (aw_fire) begin
        tail_q[out_head.cq] <= out_head.next_tail;
      end
      if (cq_create) begin
        tail_q[ctrl_all_qcfg.qid] <= '0;
      end
    end
  end

  assign cpl_arb_cq_tail = tail_q;
  // The interrupt event is registered, so okn_intr sees it the cycle after the CQE AW.
  logic cqe_event_q;
  vec_t cqe_event_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_event_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      cqe_event_q <= 1'b0;
    end else if (aw_fire || cqe_event_q) begin
      cqe_event_q <= aw_fire && out_head.ien;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) cqe_event_vector_q <= out_head.vector;
  end

  assign cpl_intr_cqe_valid  = cqe_event_q;
  assign cpl_intr_cqe_vector = cqe_event_vector_q;

endmodule
