// Host memory read port with AR arbitration over three sources and R routing by ID.
module okn_axi_rd_mux
  import okn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,

    // SQE FETCH
    input  logic    fetch_rd_req_valid,
    output logic    rd_fetch_req_ready,
    input  rd_req_t fetch_rd_req,
    output logic    rd_fetch_rsp_valid,
    input  logic    fetch_rd_rsp_ready,
    output rd_rsp_t rd_fetch_rsp,

    // PRP LIST
    input  logic    prp_rd_req_valid,
    output logic    rd_prp_req_ready,
    input  rd_req_t prp_rd_req,
    output logic    rd_prp_rsp_valid,
    input  logic    prp_rd_rsp_ready,
    output rd_rsp_t rd_prp_rsp,

    // DATA MOVER
    input  logic    dm_rd_req_valid,
    output logic    rd_dm_req_ready,
    input  rd_req_t dm_rd_req,
    output logic    rd_dm_rsp_valid,
    input  logic    dm_rd_rsp_ready,
    output rd_rsp_t rd_dm_rsp,

    // HOST PORT
    output logic    dma_host_arvalid,
    input  logic    host_dma_arready,
    output axi_ax_t dma_host_ar,
    input  logic    host_dma_rvalid,
    output logic    dma_host_rready,
    input  axi_r_t  host_dma_r,

    output logic rd_ctrl_idle
);

  // Enough for every fetch, PRP and data tag at once.
  localparam int unsigned OUTSTANDING_W = RD_TAG_W + 3;
  localparam logic [3:0] AR_CACHE = 4'b0011;
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned R_DEPTH = 2;
  localparam int unsigned SKID_DEPTH = 2;

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  logic               ar_slot_free;
  logic               ar_load;
  axi_ax_t            ar_load_data;
  logic               ar_fire;
  logic         [1:0] ar_count;
  // Equal to ar_slot_free and read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               ar_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               grant_fetch;
  logic               grant_prp;
  logic               grant_dm;
  rd_src_e            grant_source;
  rd_req_t            grant_req;
  rd_src_e            r_source;
  logic               r_fire;
  logic               r_last_fire;
  outstanding_t       outstanding_q;

  // PRP AND DATA INPUT REGISTERS
  // A request goes straight to the AR queue when nothing of its source is waiting and no higher
  // source takes the slot, and into its own register otherwise. The ready is the register's
  // room only, so it never waits on another source's valid.
  logic               prp_skid_valid;
  logic               prp_skid_pop;
  logic               prp_skid_push;
  // Room flags of the input registers, read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               prp_skid_ready;
  logic               dm_skid_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  rd_req_t            prp_skid_head;
  logic         [1:0] prp_skid_count;
  logic               prp_in_fire;
  logic               prp_candidate;
  rd_req_t            prp_candidate_req;
  logic               dm_skid_valid;
  logic               dm_skid_pop;
  logic               dm_skid_push;
  rd_req_t            dm_skid_head;
  logic         [1:0] dm_skid_count;
  logic               dm_in_fire;
  logic               dm_candidate;
  rd_req_t            dm_candidate_req;

  // READIES
  // Quiesce falls in the cycle of the clear pulse, while the sources still show the requests
  // they held through the drain. Nothing is taken in that cycle, because the sources forget
  // those requests at its end. Each ready is a flop holding next cycle's room and the quiesce
  // of this cycle, ANDed with quiesce, so the only input that reaches a ready is quiesce.
  logic               fetch_open_q;
  logic               prp_open_q;
  logic               dm_open_q;
  logic         [1:0] ar_count_next;
  logic         [1:0] prp_skid_count_next;
  logic         [1:0] dm_skid_count_next;

  assign ar_count_next = ar_count + 2'(ar_load) - 2'(ar_fire);
  assign prp_skid_count_next = prp_skid_count + 2'(prp_skid_push) - 2'(prp_skid_pop);
  assign dm_skid_count_next = dm_skid_count + 2'(dm_skid_push) - 2'(dm_skid_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_open_q <= 1'b1;
      prp_open_q   <= 1'b1;
      dm_open_q    <= 1'b1;
    end else begin
      fetch_open_q <= (ar_count_next != 2'(AR_DEPTH)) && !ctrl_all_quiesce;
      prp_open_q   <= (prp_skid_count_next != 2'(SKID_DEPTH)) && !ctrl_all_quiesce;
      dm_open_q    <= (dm_skid_count_next != 2'(SKID_DEPTH)) && !ctrl_all_quiesce;
    end
  end

  assign rd_fetch_req_ready = fetch_open_q && !ctrl_all_quiesce;
  assign rd_prp_req_ready = prp_open_q && !ctrl_all_quiesce;
  assign rd_dm_req_ready = dm_open_q && !ctrl_all_quiesce;

  assign prp_in_fire = prp_rd_req_valid && rd_prp_req_ready;
  assign dm_in_fire = dm_rd_req_valid && rd_dm_req_ready;

  assign prp_candidate = prp_skid_valid || prp_in_fire;
  assign prp_candidate_req = prp_skid_valid ? prp_skid_head : prp_rd_req;
  assign dm_candidate = dm_skid_valid || dm_in_fire;
  assign dm_candidate_req = dm_skid_valid ? dm_skid_head : dm_rd_req;

  // AR ARBITRATION
  // Two entries keep full rate without a path from ARREADY back to the sources.
  assign ar_slot_free = (ar_count != 2'(AR_DEPTH));

  assign grant_fetch = fetch_rd_req_valid && rd_fetch_req_ready;
  assign grant_prp = ar_slot_free && prp_candidate && !grant_fetch;
  assign grant_dm = ar_slot_free && dm_candidate && !grant_fetch && !prp_candidate;

  assign ar_load = grant_fetch || grant_prp || grant_dm;

  assign prp_skid_pop = grant_prp && prp_skid_valid;
  assign prp_skid_push = prp_in_fire && !(grant_prp && !prp_skid_valid);
  assign dm_skid_pop = grant_dm && dm_skid_valid;
  assign dm_skid_push = dm_in_fire && !(grant_dm && !dm_skid_valid);

  okn_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(SKID_DEPTH)
  ) u_prp_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(prp_skid_push),
      .push_ready(prp_skid_ready),
      .push_data (prp_rd_req),
      .pop_valid (prp_skid_valid),
      .pop_ready (prp_skid_pop),
      .pop_data  (prp_skid_head),
      .count     (prp_skid_count)
  );

  okn_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(SKID_DEPTH)
  ) u_dm_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(dm_skid_push),
      .push_ready(dm_skid_ready),
      .push_data (dm_rd_req),
      .pop_valid (dm_skid_valid),
      .pop_ready (dm_skid_pop),
      .pop_data  (dm_skid_head),
      .count     (dm_skid_count)
  );

  always_comb begin
    grant_source = RD_SRC_DATA;
    grant_req    = dm_candidate_req;
    if (grant_fetch) begin
      grant_source = RD_SRC_FETCH;
      grant_req    = fetch_rd_req;
    end else if (grant_prp) begin
      grant_source = RD_SRC_PRP;
      grant_req    = prp_candidate_req;
    end
  end

  // AR REGISTER
  always_comb begin
    ar_load_data.id    = {grant_source, grant_req.tag};
    ar_load_data.addr  = grant_req.addr;
    ar_load_data.len   = grant_req.len;
    ar_load_data.size  = AXI_SIZE_32B;
    ar_load_data.burst = AXI_BURST_INCR;
    ar_load_data.cache = AR_CACHE;
    ar_load_data.prot  = '0;
  end

  okn_fifo #(
      .WIDTH($bits(axi_ax_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(ar_load),
      .push_ready(ar_push_ready),
      .push_data (ar_load_data),
      .pop_valid (dma_host_arvalid),
      .pop_ready (host_dma_arready),
      .pop_data  (dma_host_ar),
      .count     (ar_count)
  );

  assign ar_fire = dma_host_arvalid && host_dma_arready;

  // R INPUT BUFFER
  // Two entries keep full rate and leave no path from the R channel's inputs to RREADY.
  logic         r_head_valid;
  logic         r_head_ready;
  axi_r_t       r_head;
  logic   [1:0] r_count;

  okn_fifo #(
      .WIDTH($bits(axi_r_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(host_dma_rvalid),
      .push_ready(dma_host_rready),
      .push_data (host_dma_r),
      .pop_valid (r_head_valid),
      .pop_ready (r_head_ready),
      .pop_data  (r_head),
      .count     (r_count)
  );

  // R ROUTING
  assign r_source = rd_src_e'(r_head.id[AXI_ID_W-1-:2]);

  always_comb begin
    rd_fetch_rsp.tag     = r_head.id[RD_TAG_W-1:0];
    rd_fetch_rsp.data    = r_head.data;
    rd_fetch_rsp.resp    = r_head.resp;
    rd_fetch_rsp.last    = r_head.last;
    rd_fetch_rsp.discard = ctrl_all_quiesce;
  end

  assign rd_prp_rsp = rd_fetch_rsp;
  assign rd_dm_rsp = rd_fetch_rsp;

  assign rd_fetch_rsp_valid = r_head_valid && (r_source == RD_SRC_FETCH);
  assign rd_prp_rsp_valid = r_head_valid && (r_source == RD_SRC_PRP);
  assign rd_dm_rsp_valid = r_head_valid && (r_source == RD_SRC_DATA);

  // A beat with the unused source code is taken and dropped so the port cannot hang.
  always_comb begin
    case (r_source)
      RD_SRC_FETCH: r_head_ready = fetch_rd_rsp_ready;
      RD_SRC_PRP:   r_head_ready = prp_rd_rsp_ready;
      RD_SRC_DATA:  r_head_ready = dm_rd_rsp_ready;
      default:      r_head_ready = 1'b1;
    endcase
  end

  // OUTSTANDING READS
  assign r_fire      = host_dma_rvalid && dma_host_rready;
  assign r_last_fire = r_fire && host_dma_r.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_fire != r_last_fire) begin
      outstanding_q <= ar_fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign rd_ctrl_idle = (outstanding_q == '0) && (ar_count == '0) && (r_count == '0)
      && (prp_skid_count == '0) && (dm_skid_count == '0);

endmodule
