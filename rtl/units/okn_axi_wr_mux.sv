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
  localparam int unsigned NUM_SOURCES = 3;

  typedef enum logic [1:0] {
    WR_SRC_DM   = 2'd0,
    WR_SRC_CPL  = 2'd1,
    WR_SRC_INTR = 2'd2
  } wr_src_e;

  typedef struct packed {
    logic [NUM_SOURCES-1:0] owner;  // one-hot by wr_src_e
    logic [AXI_LEN_W-1:0]   len;
  } steer_t;

  typedef struct packed {
    wr_src_e  source;
    cmd_tag_t tag;
  } write_record_t;

  typedef logic [RECORD_PTR_W-1:0] record_ptr_t;
  typedef logic [RECORD_CNT_W-1:0] record_cnt_t;

  // REQUEST COPIES
  logic          [  NUM_SOURCES-1:0] src_valid;
  wr_req_t       [  NUM_SOURCES-1:0] src_req;
  logic          [  NUM_SOURCES-1:0] held_q;
  wr_req_t       [  NUM_SOURCES-1:0] held_req_q;
  logic          [  NUM_SOURCES-1:0] offer_q;  // the ready and the take of each source

  // AW ARBITRATION
  logic          [      NUM_IDS-1:0] id_full;
  logic                              dm_room;
  // Eligibility in the cycle of the offer, read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              dm_eligible;
  logic                              cpl_eligible;
  logic                              intr_eligible;
  logic                              offer_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              accept;
  wr_src_e                           grant_source;
  wr_req_t                           grant_req;
  axi_ax_t                           grant_aw;
  logic                              aw_push_ready;
  logic          [     AW_CNT_W-1:0] aw_count;
  logic          [  STEER_CNT_W-1:0] steer_count;
  // The W fill count is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     AW_CNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              steer_push_ready;

  // W STEERING
  logic                              steer_valid;
  logic                              steer_pop;
  steer_t                            steer_head;
  logic                              steer_load;
  logic                              steer_fifo_valid;
  logic                              steer_fifo_push;
  logic                              steer_fifo_pop;
  steer_t                            steer_fifo_head;
  steer_t                            steer_in;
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

  // DRAIN EXIT
  // Quiesce falls in the cycle of the clear pulse, while the sources still show the requests
  // they held through the drain. Nothing is taken from the second cycle of quiesce through the
  // clear cycle, because the sources forget those requests and their beats at the clear, and
  // the copies are dropped with them.
  logic                              quiesce_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_last_q <= 1'b0;
    end else if (ctrl_all_quiesce || quiesce_last_q) begin
      quiesce_last_q <= ctrl_all_quiesce;
    end
  end

  // REQUEST COPIES
  // The pick works on a copy of each source's request made in the cycle before, so a request is
  // taken at the earliest in the cycle after its valid rises.
  assign src_valid[WR_SRC_DM] = dm_wr_req_valid;
  assign src_valid[WR_SRC_CPL] = cpl_wr_req_valid;
  assign src_valid[WR_SRC_INTR] = intr_wr_req_valid;
  assign src_req[WR_SRC_DM] = dm_wr_req;
  assign src_req[WR_SRC_CPL] = cpl_wr_req;
  assign src_req[WR_SRC_INTR] = intr_wr_req;

  for (genvar src = 0; src < NUM_SOURCES; src++) begin : g_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[src] <= 1'b0;
      end else begin
        held_q[src] <= src_valid[src] && !offer_q[src] && !quiesce_last_q;
      end
    end

    always_ff @(posedge clk) begin
      if (src_valid[src] && !held_q[src]) begin
        held_req_q[src] <= src_req[src];
      end
    end
  end

  // SOURCE SELECTION
  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id_full
    assign id_full[id] = (record_count_q[id] == record_cnt_t'(RECORDS_PER_ID));
  end

  // Data AWs are taken only while at most one burst of W beats is owed. Data accepted further
  // ahead would hold a later CQE or MSI-X W behind it, because W follows AW order.
  assign dm_room = (owed_q <= OWED_W'(DM_OWED_MAX));
  assign dm_eligible = held_q[WR_SRC_DM] && !id_full[held_req_q[WR_SRC_DM].awid] && dm_room;
  assign cpl_eligible = held_q[WR_SRC_CPL] && !id_full[held_req_q[WR_SRC_CPL].awid];
  assign intr_eligible = held_q[WR_SRC_INTR] && !id_full[held_req_q[WR_SRC_INTR].awid];
  assign offer_open = !quiesce_last_q && aw_push_ready && steer_push_ready;

  // OFFER OF THE NEXT CYCLE
  // The offer is decided a cycle ahead from next cycle's copies and room, so each ready is a
  // flop. The record count and owed beats are predicted without this cycle's B and W beat,
  // which can only hold a request back by one cycle, never let one through early.
  logic  [NUM_SOURCES-1:0] held_next;
  awid_t [NUM_SOURCES-1:0] copy_awid_next;
  logic  [NUM_SOURCES-1:0] eligible_next;
  logic  [NUM_SOURCES-1:0] offer_next;
  logic  [    NUM_IDS-1:0] id_full_next;
  logic  [     OWED_W-1:0] owed_grown;
  logic                    dm_room_next;
  logic  [   AW_CNT_W-1:0] aw_count_next;
  logic  [STEER_CNT_W-1:0] steer_count_next;
  logic                    offer_open_next;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id_full_next
    assign id_full_next[id] = id_full[id]
        || ((record_count_q[id] == record_cnt_t'(RECORDS_PER_ID - 1)) && accept
            && (grant_req.awid == awid_t'(id)));
  end

  assign owed_grown = accept ? owed_q + OWED_W'(grant_req.len) + 1'b1 : owed_q;
  assign dm_room_next = (owed_grown <= OWED_W'(DM_OWED_MAX));

  assign aw_count_next = aw_count + AW_CNT_W'(accept)
      - AW_CNT_W'(dma_host_awvalid && host_dma_awready);
  assign steer_count_next = steer_count + STEER_CNT_W'(steer_fifo_push)
      - STEER_CNT_W'(steer_fifo_pop);
  assign offer_open_next = !ctrl_all_quiesce && (aw_count_next != AW_CNT_W'(AW_DEPTH))
      && (steer_count_next != STEER_CNT_W'(STEER_DEPTH));

  for (genvar src = 0; src < NUM_SOURCES; src++) begin : g_next
    assign held_next[src] = src_valid[src] && !offer_q[src] && !quiesce_last_q;
    assign copy_awid_next[src] = held_q[src] ? held_req_q[src].awid : src_req[src].awid;
    assign eligible_next[src] = held_next[src] && !id_full_next[copy_awid_next[src]]
        && ((src != WR_SRC_DM) || dm_room_next);
  end

  assign offer_next[WR_SRC_INTR] = offer_open_next && eligible_next[WR_SRC_INTR];
  assign offer_next[WR_SRC_CPL] = offer_open_next && eligible_next[WR_SRC_CPL]
      && !eligible_next[WR_SRC_INTR];
  assign offer_next[WR_SRC_DM] = offer_open_next && eligible_next[WR_SRC_DM]
      && !eligible_next[WR_SRC_INTR] && !eligible_next[WR_SRC_CPL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= '0;
    end else begin
      offer_q <= offer_next;
    end
  end

  // The offer is the handshake. A copy exists only if its source was valid in the cycle before
  // and was not taken, and a source holds its request until taken, so an offered source is
  // always valid. A request shown before quiesce rose can still be taken in the first cycle of
  // quiesce, and the drain waits for it like any other.
  assign wr_intr_req_ready = offer_q[WR_SRC_INTR];
  assign wr_cpl_req_ready = offer_q[WR_SRC_CPL];
  assign wr_dm_req_ready = offer_q[WR_SRC_DM];
  assign accept = |offer_q;

  always_comb begin
    grant_source = WR_SRC_DM;
    grant_req    = held_req_q[WR_SRC_DM];
    if (offer_q[WR_SRC_INTR]) begin
      grant_source = WR_SRC_INTR;
      grant_req    = held_req_q[WR_SRC_INTR];
    end else if (offer_q[WR_SRC_CPL]) begin
      grant_source = WR_SRC_CPL;
      grant_req    = held_req_q[WR_SRC_CPL];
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
  // The head of the steering queue sits in flops of its own with a one-hot owner that is zero
  // when empty, so each beat ready is a flop through one gate.
  assign steer_in.owner = offer_q;
  assign steer_in.len = grant_req.len;
  assign steer_valid = |steer_head.owner;
  assign steer_load = !steer_valid || steer_pop;
  assign steer_fifo_pop = steer_load && steer_fifo_valid;
  assign steer_fifo_push = accept && !(steer_load && !steer_fifo_valid);

  okn_fifo #(
      .WIDTH($bits(steer_t)),
      .DEPTH(STEER_DEPTH)
  ) u_steer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(steer_fifo_push),
      .push_ready(steer_push_ready),
      .push_data (steer_in),
      .pop_valid (steer_fifo_valid),
      .pop_ready (steer_fifo_pop),
      .pop_data  (steer_fifo_head),
      .count     (steer_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_head <= '0;
    end else if (steer_load) begin
      steer_head <= steer_fifo_valid ? steer_fifo_head : steer_in;
    end
  end

  always_comb begin
    beat_valid    = dm_wr_beat_valid && steer_head.owner[WR_SRC_DM];
    beat_selected = dm_wr_beat;
    if (steer_head.owner[WR_SRC_CPL]) begin
      beat_valid    = cpl_wr_beat_valid;
      beat_selected = cpl_wr_beat;
    end else if (steer_head.owner[WR_SRC_INTR]) begin
      beat_valid    = intr_wr_beat_valid;
      beat_selected = intr_wr_beat;
    end
  end

  assign wr_dm_beat_ready = w_push_ready && steer_head.owner[WR_SRC_DM];
  assign wr_cpl_beat_ready = w_push_ready && steer_head.owner[WR_SRC_CPL];
  assign wr_intr_beat_ready = w_push_ready && steer_head.owner[WR_SRC_INTR];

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

  // The record is registered once more after the RAM, because the macro's read and row select
  // leave too little of the cycle to drive the three response ports.
  logic    [NUM_SOURCES-1:0] rsp_valid_s2;
  wr_rsp_t                   rsp_s2;

  for (genvar src = 0; src < NUM_SOURCES; src++) begin : g_rsp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_s2[src] <= 1'b0;
      end else begin
        rsp_valid_s2[src] <= b_valid_s1 && (record_read.source == wr_src_e'(src));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_s1) begin
      rsp_s2 <= b_rsp;
    end
  end

  assign wr_cpl_data_rsp_valid = rsp_valid_s2[WR_SRC_DM];
  assign wr_cpl_cqe_rsp_valid = rsp_valid_s2[WR_SRC_CPL];
  assign wr_intr_rsp_valid = rsp_valid_s2[WR_SRC_INTR];
  assign wr_cpl_data_rsp = rsp_s2;
  assign wr_cpl_cqe_rsp = rsp_s2;
  assign wr_intr_rsp = rsp_s2;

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

  assign wr_ctrl_idle = (outstanding_q == '0) && (owed_q == '0) && !b_valid_s1
      && (rsp_valid_s2 == '0);

endmodule
