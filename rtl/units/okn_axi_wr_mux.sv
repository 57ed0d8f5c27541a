// Host memory write port, the AW ordering point, with W steering and B routing by write record.
module okn_axi_wr_mux
  import okn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,

    // DATA MOVER
    input  logic     dm_wr_req_valid,
    output logic     wr_dm_req_ready,
    input  wr_req_t  dm_wr_req,
    input  logic     dm_wr_beat_valid,
    output logic     wr_dm_beat_ready,
    input  wr_beat_t dm_wr_beat,

    // COMPLETION
    input  logic     cpl_wr_req_valid,
    output logic     wr_cpl_req_ready,
    input  wr_req_t  cpl_wr_req,
    input  logic     cpl_wr_beat_valid,
    output logic     wr_cpl_beat_ready,
    input  wr_beat_t cpl_wr_beat,

    // INTERRUPTS
    input  logic     intr_wr_req_valid,
    output logic     wr_intr_req_ready,
    input  wr_req_t  intr_wr_req,
    input  logic     intr_wr_beat_valid,
    output logic     wr_intr_beat_ready,
    input  wr_beat_t intr_wr_beat,

    // B RESPONSES
    output logic    wr_cpl_data_rsp_valid,
    output wr_rsp_t wr_cpl_data_rsp,
    output logic    wr_cpl_cqe_rsp_valid,
    output wr_rsp_t wr_cpl_cqe_rsp,
    output logic    wr_intr_rsp_valid,
    output wr_rsp_t wr_intr_rsp,

    // HOST PORT
    output logic    dma_host_awvalid,
    input  logic    host_dma_awready,
    output axi_ax_t dma_host_aw,
    output logic    dma_host_wvalid,
    input  logic    host_dma_wready,
    output axi_w_t  dma_host_w,
    input  logic    host_dma_bvalid,
    output logic    dma_host_bready,
    input  axi_b_t  host_dma_b,

    output logic wr_ctrl_idle
);

  localparam int unsigned NUM_IDS = 1 << AWID_W;
  localparam int unsigned RECORDS_PER_ID = 64;
  localparam int unsigned RECORD_PTR_W = $clog2(RECORDS_PER_ID);
  localparam int unsigned RECORD_CNT_W = RECORD_PTR_W + 1;
  localparam int unsigned RECORD_ADDR_W = AWID_W + RECORD_PTR_W;
  localparam int unsigned OUTSTANDING_W = RECORD_ADDR_W + 1;
  localparam int unsigned OWED_W = OUTSTANDING_W + AXI_LEN_W;
  localparam int unsigned STEER_DEPTH = 16;
  localparam int unsigned STEER_CNT_W = $clog2(STEER_DEPTH + 1);
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned DM_OWED_MAX = 16;  // W beats of one 512-byte burst
  localparam int unsigned AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam logic [3:0] AW_CACHE = 4'b0011;

  typedef enum logic [1:0] {
    WR_SRC_DM   = 2'd0,
    WR_SRC_CPL  = 2'd1,
    WR_SRC_INTR = 2'd2
  } wr_src_e;

  typedef struct packed {
    wr_src_e              source;
    logic [AXI_LEN_W-1:0] len;
  } steer_t;

  typedef struct packed {
    wr_src_e  source;
    cmd_tag_t tag;
  } write_record_t;

  typedef logic [RECORD_PTR_W-1:0] record_ptr_t;
  typedef logic [RECORD_CNT_W-1:0] record_cnt_t;

  // AW ARBITRATION
  logic          [      NUM_IDS-1:0] id_full;
  logic                              dm_eligible;
  logic                              dm_room;
  logic                              cpl_eligible;
  logic                              intr_eligible;
  logic                              accept_open;
  logic                              accept;
  wr_src_e                           grant_source;
  wr_req_t                           grant_req;
  axi_ax_t                           grant_aw;
  logic                              aw_push_ready;
  // Fill counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     AW_CNT_W-1:0] aw_count;
  logic          [     AW_CNT_W-1:0] w_count;
  logic          [  STEER_CNT_W-1:0] steer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              steer_push_ready;

  // W STEERING
  logic                              steer_valid;
  logic                              steer_pop;
  steer_t                            steer_head;
  logic          [    AXI_LEN_W-1:0] beat_count_q;
  logic                              beat_valid;
  // The source's last flag is compared by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wr_beat_t                          beat_selected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              beat_fire;
  logic                              w_push_ready;
  logic                              w_fire;
  axi_w_t                            w_push;

  // WRITE RECORDS
  record_ptr_t   [      NUM_IDS-1:0] record_wr_ptr_q;
  record_ptr_t   [      NUM_IDS-1:0] record_rd_ptr_q;
  record_cnt_t   [      NUM_IDS-1:0] record_count_q;
  write_record_t                     record_write;
  write_record_t                     record_read;
  awid_t                             b_id;
  logic                              b_fire;
  logic                              b_valid_s1;
  logic          [              1:0] b_resp_s1;
  logic                              b_discard_s1;
  wr_rsp_t                           b_rsp;

  // DRAIN COUNTS
  logic          [OUTSTANDING_W-1:0] outstanding_q;
  logic          [       OWED_W-1:0] owed_q;

  // SOURCE SELECTION
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id_full
    assign id_full[id] = (record_count_q[id] == record_cnt_t'(RECORDS_PER_ID));
  end

  // Data AWs are taken only while at most one burst of W beats is owed. Data accepted further
  // ahead would hold a later CQE or MSI-X W behind it, because W follows AW order.
  assign dm_room       = (owed_q <= OWED_W'(DM_OWED_MAX));
  assign dm_eligible   = dm_wr_req_valid && !id_full[dm_wr_req.awid] && dm_room;
  assign cpl_eligible  = cpl_wr_req_valid && !id_full[cpl_wr_req.awid];
  assign intr_eligible = intr_wr_req_valid && !id_full[intr_wr_req.awid];
  // Quiesce falls in the cycle of the clear pulse, while the sources still show the requests
  // they held through the drain. Nothing is taken in that cycle, because the sources forget
  // those requests and their beats at its end.
  logic quiesce_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_last_q <= 1'b0;
    end else if (ctrl_all_quiesce || quiesce_last_q) begin
      quiesce_last_q <= ctrl_all_quiesce;
    end
  end

  assign accept_open = !ctrl_all_quiesce && !quiesce_last_q && aw_push_ready && steer_push_ready;

  assign wr_intr_req_ready = accept_open && !id_full[intr_wr_req.awid];
  assign wr_cpl_req_ready = accept_open && !id_full[cpl_wr_req.awid] && !intr_eligible;
  assign wr_dm_req_ready = accept_open && !id_full[dm_wr_req.awid] && dm_room && !intr_eligible
      && !cpl_eligible;

  assign accept = accept_open && (intr_eligible || cpl_eligible || dm_eligible);

  always_comb begin
    grant_source = WR_SRC_DM;
    grant_req    = dm_wr_req;
    if (intr_eligible) begin
      grant_source = WR_SRC_INTR;
      grant_req    = intr_wr_req;
    end else if (cpl_eligible) begin
      grant_source = WR_SRC_CPL;
      grant_req    = cpl_wr_req;
    end
  end

  always_comb begin
    grant_aw.id    = AXI_ID_W'(grant_req.awid);
    grant_aw.addr  = grant_req.addr;
    grant_aw.len   = grant_req.len;
    grant_aw.size  = AXI_SIZE_32B;
    grant_aw.burst = AXI_BURST_INCR;
    grant_aw.cache = AW_CACHE;
    grant_aw.prot  = '0;
  end

  // AW REGISTER
  okn_fifo #(
      .WIDTH($bits(axi_ax_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(accept),
      .push_ready(aw_push_ready),
      .push_data (grant_aw),
      .pop_valid (dma_host_awvalid),
      .pop_ready (host_dma_awready),
      .pop_data  (dma_host_aw),
      .count     (aw_count)
  );

  // W STEERING
  okn_fifo #(
      .WIDTH($bits(steer_t)),
      .DEPTH(STEER_DEPTH)
  ) u_steer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(accept),
      .push_ready(steer_push_ready),
      .push_data ({grant_source, grant_req.len}),
      .pop_valid (steer_valid),
      .pop_ready (steer_pop),
      .pop_data  (steer_head),
      .count     (steer_count)
  );

  always_comb begin
    beat_valid    = 1'b0;
    beat_selected = dm_wr_beat;
    case (steer_head.source)
      WR_SRC_CPL: begin
        beat_valid    = cpl_wr_beat_valid;
        beat_selected = cpl_wr_beat;
      end
      WR_SRC_INTR: begin
        beat_valid    = intr_wr_beat_valid;
        beat_selected = intr_wr_beat;
      end
      default: begin
        beat_valid    = dm_wr_beat_valid;
        beat_selected = dm_wr_beat;
      end
    endcase
    beat_valid = beat_valid && steer_valid;
  end

  assign wr_dm_beat_ready = steer_valid && w_push_ready && (steer_head.source == WR_SRC_DM);
  assign wr_cpl_beat_ready = steer_valid && w_push_ready && (steer_head.source == WR_SRC_CPL);
  assign wr_intr_beat_ready = steer_valid && w_push_ready && (steer_head.source == WR_SRC_INTR);

  assign beat_fire = beat_valid && w_push_ready;
  assign steer_pop = beat_fire && (beat_count_q == steer_head.len);

  // The burst length decides where a write ends, so a source's last flag never moves the steering.
  always_comb begin
    w_push.data = beat_selected.data;
    w_push.strb = beat_selected.strb;
    w_push.last = (beat_count_q == steer_head.len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (beat_fire) begin
      beat_count_q <= steer_pop ? '0 : beat_count_q + 1'b1;
    end
  end

  okn_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(AW_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(beat_fire),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (dma_host_wvalid),
      .pop_ready (host_dma_wready),
      .pop_data  (dma_host_w),
      .count     (w_count)
  );

  assign w_fire = dma_host_wvalid && host_dma_wready;

  // WRITE RECORDS
  assign record_write.source = grant_source;
  assign record_write.tag = grant_req.tag;
  assign dma_host_bready = 1'b1;
  assign b_fire = host_dma_bvalid;
  assign b_id = host_dma_b.id[AWID_W-1:0];

  okn_ram_1r1w #(
      .WIDTH($bits(write_record_t)),
      .DEPTH(NUM_IDS * RECORDS_PER_ID)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr({grant_req.awid, record_wr_ptr_q[grant_req.awid]}),
      .wr_data(record_write),
      .rd_en  (b_fire),
      .rd_addr({b_id, record_rd_ptr_q[b_id]}),
      .rd_data(record_read)
  );

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_record_ptr
    logic push_here;
    logic pop_here;

    assign push_here = accept && (grant_req.awid == awid_t'(id));
    assign pop_here  = b_fire && (b_id == awid_t'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_wr_ptr_q[id] <= '0;
      end else if (push_here) begin
        record_wr_ptr_q[id] <= record_wr_ptr_q[id] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_rd_ptr_q[id] <= '0;
      end else if (pop_here) begin
        record_rd_ptr_q[id] <= record_rd_ptr_q[id] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_count_q[id] <= '0;
      end else if (push_here != pop_here) begin
        record_count_q[id] <= push_here ? record_count_q[id] + 1'b1 : record_count_q[id] - 1'b1;
      end
    end
  end

  // B ROUTING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1 <= 1'b0;
    end else begin
      b_valid_s1 <= b_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_resp_s1    <= host_dma_b.resp;
      b_discard_s1 <= ctrl_all_quiesce;
    end
  end

  assign b_rsp.tag = record_read.tag;
  assign b_rsp.resp = b_resp_s1;
  assign b_rsp.discard = b_discard_s1;

  assign wr_cpl_data_rsp_valid = b_valid_s1 && (record_read.source == WR_SRC_DM);
  assign wr_cpl_cqe_rsp_valid = b_valid_s1 && (record_read.source == WR_SRC_CPL);
  assign wr_intr_rsp_valid = b_valid_s1 && (record_read.source == WR_SRC_INTR);
  assign wr_cpl_data_rsp = b_rsp;
  assign wr_cpl_cqe_rsp = b_rsp;
  assign wr_intr_rsp = b_rsp;

  // DRAIN COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (accept != b_fire) begin
      outstanding_q <= accept ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // One adder with carry-in covers every mix of a new request and a W beat leaving.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (accept || w_fire) begin
      if (accept) begin
        owed_q <= owed_q + OWED_W'(grant_req.len) + OWED_W'(!w_fire);
      end else begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

  assign wr_ctrl_idle = (outstanding_q == '0) && (owed_q == '0) && !b_valid_s1;

endmodule
