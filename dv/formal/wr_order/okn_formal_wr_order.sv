// Write port with three abstract sources and a host that returns B in order per ID.
// Design outputs that no property reads stay open, and only the low bits of a chosen tag are used.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n also gates the environment's valids, so nothing is offered while the design is in reset.
/* verilator lint_off SYNCASYNCNET */
module okn_formal_wr_order
  import okn_pkg::*;
#(
    parameter int unsigned TAG_IDX_W   = 3,
    parameter int unsigned ID_DEPTH    = 64,  // write records per AWID in the port
    parameter int unsigned ORDER_DEPTH = 4,   // requests accepted and not yet on the port
    parameter int unsigned BURST_DEPTH = 4,   // bursts a source has issued and not yet sent
    parameter int unsigned STEER_DEPTH = 24   // bursts accepted and not yet seen on W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [2:0]                choose_req,
    input logic [2:0][TAG_IDX_W-1:0] choose_tag,
    input logic [2:0]                choose_id,
    input logic [2:0][          1:0] choose_len,
    input logic [2:0]                choose_beat,
    input logic                      choose_awready,
    input logic                      choose_wready,
    input logic                      choose_bvalid,
    input logic                      choose_bid,
    input logic [1:0]                choose_bresp
);

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned NUM_IDS = 2;
  localparam int unsigned ID_PTR_W = $clog2(ID_DEPTH);
  localparam int unsigned ID_CNT_W = ID_PTR_W + 1;
  localparam int unsigned SEQ_W = ID_PTR_W + 3;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ORDER_CNT_W = ORDER_PTR_W + 1;
  localparam int unsigned BURST_PTR_W = $clog2(BURST_DEPTH);
  localparam int unsigned BURST_CNT_W = BURST_PTR_W + 1;
  localparam int unsigned STEER_PTR_W = $clog2(STEER_DEPTH + 1);
  localparam int unsigned ADDR_CHECK_W = 16;
  localparam int unsigned BEAT_CHECK_W = 2 + TAG_IDX_W + 2;  // source, tag and beat index

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [SEQ_W-1:0] seq_t;

  typedef enum logic [1:0] {
    SRC_DM   = 2'd0,
    SRC_CPL  = 2'd1,
    SRC_INTR = 2'd2
  } source_e;

  typedef struct packed {
    source_e source;
    tag_idx_t tag;
    logic [1:0] len;
  } burst_t;

  typedef struct packed {
    source_e                 source;
    tag_idx_t                tag;
    logic                    id;
    logic [ADDR_CHECK_W-1:0] addr;
    logic [1:0]              len;
  } accepted_t;

  typedef struct packed {
    source_e  source;
    tag_idx_t tag;
    seq_t     seq;
  } outstanding_t;

  // DESIGN SIGNALS
  logic         [NUM_SOURCES-1:0]                  req_valid;
  logic         [NUM_SOURCES-1:0]                  req_ready;
  wr_req_t      [NUM_SOURCES-1:0]                  req;
  logic         [NUM_SOURCES-1:0]                  beat_valid;
  logic         [NUM_SOURCES-1:0]                  beat_ready;
  wr_beat_t     [NUM_SOURCES-1:0]                  beat;
  logic         [NUM_SOURCES-1:0]                  rsp_valid;
  wr_rsp_t      [NUM_SOURCES-1:0]                  rsp;
  logic                                            dma_host_awvalid;
  logic                                            host_dma_awready;
  axi_ax_t                                         dma_host_aw;
  logic                                            dma_host_wvalid;
  logic                                            host_dma_wready;
  axi_w_t                                          dma_host_w;
  logic                                            host_dma_bvalid;
  logic                                            dma_host_bready;
  axi_b_t                                          host_dma_b;
  logic                                            wr_ctrl_idle;

  // SOURCE STATE
  logic         [NUM_SOURCES-1:0]                  busy_q;
  burst_t       [NUM_SOURCES-1:0]                  held_q;
  logic         [NUM_SOURCES-1:0]                  held_id_q;
  logic         [NUM_SOURCES-1:0][           11:0] serial_q;
  burst_t       [NUM_SOURCES-1:0][BURST_DEPTH-1:0] burst_q;
  logic         [NUM_SOURCES-1:0][BURST_PTR_W-1:0] burst_rd_q;
  logic         [NUM_SOURCES-1:0][BURST_PTR_W-1:0] burst_wr_q;
  logic         [NUM_SOURCES-1:0][BURST_CNT_W-1:0] burst_count_q;
  logic         [NUM_SOURCES-1:0][            1:0] beat_index_q;
  logic         [NUM_SOURCES-1:0]                  accept;
  logic         [NUM_SOURCES-1:0]                  beat_fire;

  // HOST MODEL STATE
  accepted_t    [ORDER_DEPTH-1:0]                  order_q;
  logic         [ORDER_PTR_W-1:0]                  order_rd_q;
  logic         [ORDER_PTR_W-1:0]                  order_wr_q;
  logic         [ORDER_CNT_W-1:0]                  order_count_q;
  burst_t       [STEER_DEPTH-1:0]                  steer_q;
  logic         [STEER_PTR_W-1:0]                  steer_rd_q;
  logic         [STEER_PTR_W-1:0]                  steer_wr_q;
  logic         [STEER_PTR_W-1:0]                  steer_count_q;
  logic         [            1:0]                  w_index_q;
  outstanding_t [    NUM_IDS-1:0][   ID_DEPTH-1:0] id_q;
  logic         [    NUM_IDS-1:0][   ID_PTR_W-1:0] id_rd_q;
  logic         [    NUM_IDS-1:0][   ID_PTR_W-1:0] id_wr_q;
  logic         [    NUM_IDS-1:0][   ID_CNT_W-1:0] id_count_q;
  seq_t                                            aw_seq_q;
  seq_t                                            w_done_q;
  logic                                            expect_valid_s1;
  outstanding_t                                    expect_s1;
  logic         [            1:0]                  expect_resp_s1;
  logic                                            expect_valid_s2;
  outstanding_t                                    expect_s2;
  logic         [            1:0]                  expect_resp_s2;

  // HANDSHAKES
  logic                                            any_accept;
  accepted_t                                       accepted;
  burst_t                                          steer_head;
  accepted_t                                       order_head;
  outstanding_t                                    b_head;
  logic                                            port_aw;
  logic                                            port_w;
  logic                                            port_b;
  logic                                            b_allowed;
  logic                                            aw_id;
  seq_t                                            w_distance;

  // PROPERTY TERMS
  logic                                            single_accept_ok;
  logic                                            port_order_ok;
  logic                                            w_order_ok;
  logic                                            rsp_ok;
  logic                                            idle_ok;
  logic                                            model_room_ok;

  function automatic logic [AXI_DATA_W-1:0] beat_word(input source_e source, input tag_idx_t tag,
                                                      input logic [1:0] index);
    return AXI_DATA_W'({source, tag, index});
  endfunction

  // SOURCES
  // Each source holds a request until it is taken and sends its beats in request order.
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    assign accept[s] = req_valid[s] && req_ready[s];
    assign req_valid[s] = busy_q[s];
    assign req[s].addr = AXI_ADDR_W'({s[1:0], serial_q[s]} << 2);
    assign req[s].len = AXI_LEN_W'(held_q[s].len);
    assign req[s].awid = awid_t'(held_id_q[s]);
    assign req[s].tag = cmd_tag_t'(held_q[s].tag);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[s]    <= 1'b0;
        held_q[s]    <= '0;
        held_id_q[s] <= 1'b0;
        serial_q[s]  <= '0;
      end else if (busy_q[s]) begin
        if (accept[s]) begin
          busy_q[s]   <= 1'b0;
          serial_q[s] <= serial_q[s] + 1'b1;
        end
      end else if (choose_req[s] && burst_count_q[s] != BURST_CNT_W'(BURST_DEPTH)) begin
        busy_q[s]        <= 1'b1;
        held_q[s].source <= source_e'(s);
        held_q[s].tag    <= choose_tag[s];
        held_q[s].len    <= choose_len[s];
        held_id_q[s]     <= choose_id[s];
      end
    end

    assign beat_valid[s] = choose_beat[s] && burst_count_q[s] != '0;
    assign beat_fire[s]  = beat_valid[s] && beat_ready[s];
    assign beat[s].data  = beat_word(source_e'(s), burst_q[s][burst_rd_q[s]].tag, beat_index_q[s]);
    assign beat[s].strb  = '1;
    assign beat[s].last  = (beat_index_q[s] == burst_q[s][burst_rd_q[s]].len);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_q[s]       <= '0;
        burst_rd_q[s]    <= '0;
        burst_wr_q[s]    <= '0;
        burst_count_q[s] <= '0;
        beat_index_q[s]  <= '0;
      end else begin
        if (accept[s]) begin
          burst_q[s][burst_wr_q[s]] <= held_q[s];
          burst_wr_q[s] <= burst_wr_q[s] + 1'b1;
        end
        if (beat_fire[s]) begin
          if (beat[s].last) begin
            beat_index_q[s] <= '0;
            burst_rd_q[s]   <= burst_rd_q[s] + 1'b1;
          end else begin
            beat_index_q[s] <= beat_index_q[s] + 1'b1;
          end
        end
        if (accept[s] != (beat_fire[s] && beat[s].last)) begin
          burst_count_q[s] <= accept[s] ? burst_count_q[s] + 1'b1 : burst_count_q[s] - 1'b1;
        end
      end
    end
  end

  // DESIGN
  okn_axi_wr_mux u_wr_mux (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_quiesce     (1'b0),
      .dm_wr_req_valid      (req_valid[SRC_DM]),
      .wr_dm_req_ready      (req_ready[SRC_DM]),
      .dm_wr_req            (req[SRC_DM]),
      .dm_wr_beat_valid     (beat_valid[SRC_DM]),
      .wr_dm_beat_ready     (beat_ready[SRC_DM]),
      .dm_wr_beat           (beat[SRC_DM]),
      .cpl_wr_req_valid     (req_valid[SRC_CPL]),
      .wr_cpl_req_ready     (req_ready[SRC_CPL]),
      .cpl_wr_req           (req[SRC_CPL]),
      .cpl_wr_beat_valid    (beat_valid[SRC_CPL]),
      .wr_cpl_beat_ready    (beat_ready[SRC_CPL]),
      .cpl_wr_beat          (beat[SRC_CPL]),
      .intr_wr_req_valid    (req_valid[SRC_INTR]),
      .wr_intr_req_ready    (req_ready[SRC_INTR]),
      .intr_wr_req          (req[SRC_INTR]),
      .intr_wr_beat_valid   (beat_valid[SRC_INTR]),
      .wr_intr_beat_ready   (beat_ready[SRC_INTR]),
      .intr_wr_beat         (beat[SRC_INTR]),
      .wr_cpl_data_rsp_valid(rsp_valid[SRC_DM]),
      .wr_cpl_data_rsp      (rsp[SRC_DM]),
      .wr_cpl_cqe_rsp_valid (rsp_valid[SRC_CPL]),
      .wr_cpl_cqe_rsp       (rsp[SRC_CPL]),
      .wr_intr_rsp_valid    (rsp_valid[SRC_INTR]),
      .wr_intr_rsp          (rsp[SRC_INTR]),
      .dma_host_awvalid     (dma_host_awvalid),
      .host_dma_awready     (host_dma_awready),
      .dma_host_aw          (dma_host_aw),
      .dma_host_wvalid      (dma_host_wvalid),
      .host_dma_wready      (host_dma_wready),
      .dma_host_w           (dma_host_w),
      .host_dma_bvalid      (host_dma_bvalid),
      .dma_host_bready      (dma_host_bready),
      .host_dma_b           (host_dma_b),
      .wr_ctrl_idle         (wr_ctrl_idle)
  );

  // ACCEPTANCE ORDER
  assign any_accept = |accept;

  always_comb begin
    accepted = '0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      if (accept[s]) begin
        accepted.source = source_e'(s);
        accepted.tag    = held_q[s].tag;
        accepted.id     = held_id_q[s];
        accepted.addr   = ADDR_CHECK_W'(req[s].addr);
        accepted.len    = held_q[s].len;
      end
    end
  end

  assign order_head = order_q[order_rd_q];
  assign steer_head = steer_q[steer_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_rd_q    <= '0;
      order_wr_q    <= '0;
      order_count_q <= '0;
      steer_q       <= '0;
      steer_rd_q    <= '0;
      steer_wr_q    <= '0;
      steer_count_q <= '0;
      w_index_q     <= '0;
    end else begin
      if (any_accept) begin
        order_q[order_wr_q] <= accepted;
        order_wr_q <= order_wr_q + 1'b1;
        steer_q[steer_wr_q] <= '{source: accepted.source, tag: accepted.tag, len: accepted.len};
        steer_wr_q <= (steer_wr_q == STEER_PTR_W'(STEER_DEPTH - 1)) ? '0 : steer_wr_q + 1'b1;
      end
      if (port_aw) order_rd_q <= order_rd_q + 1'b1;
      if (any_accept != port_aw) begin
        order_count_q <= port_aw ? order_count_q - 1'b1 : order_count_q + 1'b1;
      end
      if (port_w) begin
        if (w_index_q == steer_head.len) begin
          w_index_q  <= '0;
          steer_rd_q <= (steer_rd_q == STEER_PTR_W'(STEER_DEPTH - 1)) ? '0 : steer_rd_q + 1'b1;
        end else begin
          w_index_q <= w_index_q + 1'b1;
        end
      end
      if (any_accept != (port_w && w_index_q == steer_head.len)) begin
        steer_count_q <= any_accept ? steer_count_q + 1'b1 : steer_count_q - 1'b1;
      end
    end
  end

  // HOST WRITE CHANNELS
  // B for an ID comes back in AW order and only once the W burst of that AW has passed.
  assign host_dma_awready = choose_awready;
  assign host_dma_wready = choose_wready;
  assign port_aw = dma_host_awvalid && host_dma_awready;
  assign port_w = dma_host_wvalid && host_dma_wready;
  assign aw_id = dma_host_aw.id[0];
  assign b_head = id_q[choose_bid][id_rd_q[choose_bid]];
  assign w_distance = seq_t'(w_done_q - b_head.seq);
  assign b_allowed = (id_count_q[choose_bid] != '0) && (w_distance != '0) && !w_distance[SEQ_W-1];
  assign host_dma_bvalid = rst_n && choose_bvalid && b_allowed;
  assign host_dma_b.id = AXI_ID_W'(choose_bid);
  assign host_dma_b.resp = choose_bresp;
  assign port_b = host_dma_bvalid && dma_host_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q       <= '0;
      id_rd_q    <= '0;
      id_wr_q    <= '0;
      id_count_q <= '0;
      aw_seq_q   <= '0;
      w_done_q   <= '0;
    end else begin
      if (port_aw) begin
        id_q[aw_id][id_wr_q[aw_id]] <= '{
            source: order_head.source,
            tag: order_head.tag,
            seq: aw_seq_q
        };
        id_wr_q[aw_id] <= id_wr_q[aw_id] + 1'b1;
        aw_seq_q <= aw_seq_q + 1'b1;
      end
      if (port_w && dma_host_w.last) w_done_q <= w_done_q + 1'b1;
      if (port_b) id_rd_q[choose_bid] <= id_rd_q[choose_bid] + 1'b1;
      for (int i = 0; i < NUM_IDS; i++) begin
        if ((port_aw && aw_id == i[0]) != (port_b && choose_bid == i[0])) begin
          id_count_q[i] <= (port_aw && aw_id == i[0]) ? id_count_q[i] + 1'b1 : id_count_q[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s1 <= 1'b0;
      expect_s1       <= '0;
      expect_resp_s1  <= '0;
    end else begin
      expect_valid_s1 <= port_b;
      if (port_b) begin
        expect_s1      <= b_head;
        expect_resp_s1 <= choose_bresp;
      end
    end
  end

  // The write port delivers a response two cycles after its B.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_s2 <= 1'b0;
      expect_s2       <= '0;
      expect_resp_s2  <= '0;
    end else begin
      expect_valid_s2 <= expect_valid_s1;
      if (expect_valid_s1) begin
        expect_s2      <= expect_s1;
        expect_resp_s2 <= expect_resp_s1;
      end
    end
  end

  // PROPERTY TERMS
  assign single_accept_ok = (accept & (accept - 1'b1)) == '0;

  assign port_order_ok = (order_count_q != '0)
      && dma_host_aw.id == AXI_ID_W'(order_head.id)
      && ADDR_CHECK_W'(dma_host_aw.addr) == order_head.addr
      && dma_host_aw.len == AXI_LEN_W'(order_head.len);

  assign w_order_ok = (steer_count_q != '0)
      && BEAT_CHECK_W'(dma_host_w.data) == BEAT_CHECK_W'(beat_word(
      steer_head.source, steer_head.tag, w_index_q
  )) && dma_host_w.last == (w_index_q == steer_head.len);

  always_comb begin
    rsp_ok = 1'b1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (rsp_valid[s] != (expect_valid_s2 && expect_s2.source == source_e'(s))) rsp_ok = 1'b0;
      if (rsp_valid[s] && (tag_idx_t'(rsp[s].tag) != expect_s2.tag || rsp[s].resp != expect_resp_s2
                           || rsp[s].discard)) begin
        rsp_ok = 1'b0;
      end
    end
  end

  assign idle_ok = !wr_ctrl_idle
      || (order_count_q == '0 && steer_count_q == '0 && id_count_q == '0 && !expect_valid_s1 && !expect_valid_s2);

  assign model_room_ok = !(any_accept && order_count_q == ORDER_CNT_W'(ORDER_DEPTH))
      && !(any_accept && steer_count_q == STEER_PTR_W'(STEER_DEPTH))
      && !(port_aw && id_count_q[aw_id] == ID_CNT_W'(ID_DEPTH));

`ifdef FORMAL
  // FORMAL PROPERTIES
  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      wo_single_accept : assert (single_accept_ok);
      wo_port_order : assert (!port_aw || port_order_ok);
      wo_w_order : assert (!port_w || w_order_ok);
      wo_rsp : assert (rsp_ok);
      wo_idle : assert (idle_ok);
      wo_model_room : assert (model_room_ok);
      wo_three_sources_waiting : cover (id_count_q[0] >= ID_CNT_W'(3) && steer_count_q >= 3);
    end
  end
`endif

`ifdef VERILATOR
  // SVA TWINS
  int unsigned sva_errors = 0;

  wo_single_accept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) any_accept |-> $onehot(accept))
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  wo_port_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) port_aw |-> port_order_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  wo_w_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) port_w |-> w_order_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_rsp
    wo_rsp_sva :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_b && b_head.source == source_e'(s)) |=> ##1 rsp_valid[s]
        && tag_idx_t'(rsp[s].tag) == $past(
        b_head.tag, 2
    ) && rsp[s].resp == $past(
        choose_bresp, 2
    ))
    else begin
      sva_errors++;
      $display("%m failed at %0t", $time);
    end
  end

  wo_no_stray_rsp_sva :
  assert property (@(posedge clk) disable iff (!rst_n) (|rsp_valid) |-> $past(port_b, 2))
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  wo_idle_sva :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ctrl_idle |-> idle_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  wo_model_room_sva :
  assert property (@(posedge clk) disable iff (!rst_n) model_room_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end
`endif

endmodule
