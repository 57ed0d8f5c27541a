// Staging buffer: sixteen dword lanes shared by the host and media ports, plus the slot pool.
module okn_stage_buf
  import okn_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    input logic [SLOT_W:0] mbx_buf_wr_limit,
    input logic [SLOT_W:0] mbx_buf_ftl_limit,
    input logic [SLOT_W:0] mbx_buf_fw_limit,

    input  logic          dm_buf_req_valid,
    output logic          buf_dm_req_ready,
    input  buf_host_req_t dm_buf_req,
    output logic          buf_dm_rdata_valid,
    output buf_row_t      buf_dm_rdata,

    input  logic  dm_buf_alloc_valid,
    input  logic  dm_buf_alloc_cont,
    output logic  buf_dm_alloc_ready,
    output slot_t buf_dm_alloc_slot,
    input  logic  dm_buf_free_valid,
    input  slot_t dm_buf_free,

    output logic  nvme_ftl_grant_valid,
    input  logic  ftl_nvme_grant_ready,
    output slot_t nvme_ftl_grant,
    input  logic  ftl_nvme_release_valid,
    output logic  nvme_ftl_release_ready,
    input  slot_t ftl_nvme_release,

    input  logic       ftl_buf_req_valid,
    output logic       buf_ftl_req_ready,
    input  media_req_t ftl_buf_req,
    output logic       buf_ftl_rdata_valid,
    output buf_row_t   buf_ftl_rdata,

    input  logic  mbx_buf_fw_alloc_valid,
    output logic  buf_mbx_fw_alloc_ready,
    output slot_t buf_mbx_fw_alloc_slot,
    input  logic  mbx_buf_fw_free_valid,
    input  slot_t mbx_buf_fw_free,

    input  logic       mbx_buf_win_req_valid,
    output logic       buf_mbx_win_req_ready,
    input  media_req_t mbx_buf_win_req,
    output logic       buf_mbx_win_rdata_valid,
    output buf_row_t   buf_mbx_win_rdata
);

  localparam int unsigned LANE_DEPTH = NUM_SLOTS * (PAGE_BYTES / SQE_BYTES);
  localparam int unsigned LANE_ADDR_W = $clog2(LANE_DEPTH);
  localparam int unsigned LANE_IDX_W = $clog2(BUF_LANES);
  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOTS);

  typedef logic [LANE_IDX_W-1:0] lane_idx_t;
  typedef logic [LANE_ADDR_W-1:0] lane_addr_t;

  // ACCESS ARBITRATION
  // The window goes behind the FTL on the media side, except after it has waited through
  // WIN_AGE_LIMIT FTL accesses, so the FTL keeps 8 of every 9 media accesses it asks for.
  localparam int unsigned WIN_AGE_LIMIT = 8;
  localparam int unsigned WIN_AGE_W = $clog2(WIN_AGE_LIMIT + 1);

  logic                       phase_media_q;
  logic                       host_fire;
  logic                       media_valid;
  logic                       media_ok;
  logic                       media_fire;
  logic                       win_aged;
  logic                       win_pick;
  logic                       win_fire;
  logic                       ftl_fire;
  logic                       access_fire;
  logic       [WIN_AGE_W-1:0] win_age_q;
  media_req_t                 media_req;

  assign media_valid = ftl_buf_req_valid || mbx_buf_win_req_valid;
  assign media_ok = phase_media_q || !dm_buf_req_valid;
  assign win_aged = win_age_q == WIN_AGE_W'(WIN_AGE_LIMIT);
  assign win_pick = mbx_buf_win_req_valid && (!ftl_buf_req_valid || win_aged);
  assign buf_dm_req_ready = !phase_media_q || !media_valid;
  // The FTL ready leaves out the FTL valid, so the block has no input to output path there.
  assign buf_ftl_req_ready = media_ok && !(mbx_buf_win_req_valid && win_aged);
  assign buf_mbx_win_req_ready = media_ok && (!ftl_buf_req_valid || win_aged);
  assign host_fire = dm_buf_req_valid && buf_dm_req_ready;
  assign ftl_fire = ftl_buf_req_valid && buf_ftl_req_ready;
  assign win_fire = mbx_buf_win_req_valid && buf_mbx_win_req_ready;
  assign media_fire = ftl_fire || win_fire;
  assign access_fire = host_fire || media_fire;
  assign media_req = win_pick ? mbx_buf_win_req : ftl_buf_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_age_q <= '0;
    end else if (win_fire) begin
      win_age_q <= '0;
    end else if (ftl_fire && mbx_buf_win_req_valid) begin
      win_age_q <= win_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_media_q <= 1'b0;
    end else begin
      phase_media_q <= !phase_media_q;
    end
  end

  // LANE ADDRESSES AND WRITE DATA
  lane_idx_t                        host_start;
  logic       [BUF_LANES-1:0]       lane_en_s0;
  logic       [BUF_LANES-1:0]       lane_we_s0;
  lane_addr_t [BUF_LANES-1:0]       lane_addr_s0;
  logic       [BUF_LANES-1:0][31:0] lane_wdata_s0;

  assign host_start = dm_buf_req.dword[LANE_IDX_W-1:0];

  always_comb begin
    for (int lane = 0; lane < BUF_LANES; lane++) begin
      lane_idx_t window_idx;
      logic      wrap;
      row_t      row;
      slot_t     slot;

      window_idx = lane_idx_t'(lane) - host_start;
      wrap = lane_idx_t'(lane) < host_start;
      row = dm_buf_req.dword[SLOT_DWORD_W-1:LANE_IDX_W] + row_t'(wrap);
      slot = (wrap && (&dm_buf_req.dword[SLOT_DWORD_W-1:LANE_IDX_W])) ? dm_buf_req.slot_next :
          dm_buf_req.slot_first;

      if (host_fire) begin
        lane_we_s0[lane] = dm_buf_req.write;
        lane_en_s0[lane] = !dm_buf_req.write || dm_buf_req.dword_en[window_idx];
        lane_addr_s0[lane] = lane_addr_t'({slot[SLOT_IDX_W-1:0], row});
        lane_wdata_s0[lane] = dm_buf_req.data[int'(window_idx)*32+:32];
      end else begin
        lane_we_s0[lane] = media_req.write;
        lane_en_s0[lane] = media_fire && (!media_req.write || media_req.dword_en[lane]);
        lane_addr_s0[lane] = lane_addr_t'({media_req.slot[SLOT_IDX_W-1:0], media_req.row});
        lane_wdata_s0[lane] = media_req.data[lane*32+:32];
      end
    end
  end

  // REQUEST REGISTER
  // Every lane RAM pin is driven from here, a cycle after the access is accepted. It is not
  // emptied by ctrl_all_clear, so a write accepted before the clear still lands.
  logic       [BUF_LANES-1:0]       lane_en_s1;
  logic       [BUF_LANES-1:0]       lane_we_s1;
  lane_addr_t [BUF_LANES-1:0]       lane_addr_s1;
  logic       [BUF_LANES-1:0][31:0] lane_wdata_s1;
  logic       [BUF_LANES-1:0][31:0] lane_rdata_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en_s1 <= '0;
      lane_we_s1 <= '0;
    end else if (access_fire || (|lane_en_s1)) begin
      lane_en_s1 <= lane_en_s0;
      lane_we_s1 <= lane_we_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (access_fire) begin
      lane_addr_s1  <= lane_addr_s0;
      lane_wdata_s1 <= lane_wdata_s0;
    end
  end

  // LANE RAMS
  for (genvar lane = 0; lane < BUF_LANES; lane++) begin : g_lane
    okn_ram_1p #(
        .WIDTH(32),
        .DEPTH(LANE_DEPTH)
    ) u_lane_ram (
        .clk  (clk),
        .en   (lane_en_s1[lane]),
        .we   (lane_we_s1[lane]),
        .addr (lane_addr_s1[lane]),
        .wdata(lane_wdata_s1[lane]),
        .rdata(lane_rdata_s2[lane])
    );
  end

  // READ RETURN
  // Every port gets its data three cycles after acceptance. The host side must not take longer,
  // because the data mover pushes its four-entry return FIFO at acceptance without a room test.
  logic      host_rd_s1;
  logic      host_rd_s2;
  logic      host_rd_s3;
  lane_idx_t host_start_s1;
  lane_idx_t host_start_s2;
  buf_row_t  host_rotated_s2;
  buf_row_t  host_rdata_s3;
  logic      media_rd_s1;
  logic      media_rd_s2;
  logic      media_rd_s3;
  buf_row_t  media_rdata_s3;

  always_comb begin
    for (int idx = 0; idx < BUF_LANES; idx++) begin
      host_rotated_s2[idx*32+:32] = lane_rdata_s2[lane_idx_t'(idx)+host_start_s2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rd_s1  <= 1'b0;
      host_rd_s2  <= 1'b0;
      host_rd_s3  <= 1'b0;
      media_rd_s1 <= 1'b0;
      media_rd_s2 <= 1'b0;
      media_rd_s3 <= 1'b0;
    end else if (ctrl_all_clear) begin
      host_rd_s1  <= 1'b0;
      host_rd_s2  <= 1'b0;
      host_rd_s3  <= 1'b0;
      media_rd_s1 <= 1'b0;
      media_rd_s2 <= 1'b0;
      media_rd_s3 <= 1'b0;
    end else begin
      host_rd_s1  <= host_fire && !dm_buf_req.write;
      host_rd_s2  <= host_rd_s1;
      host_rd_s3  <= host_rd_s2;
      media_rd_s1 <= ftl_fire && !ftl_buf_req.write;
      media_rd_s2 <= media_rd_s1;
      media_rd_s3 <= media_rd_s2;
    end
  end

  // Window reads are reset by rst_n only, so a read made just before a controller clear still
  // returns and the mailbox never waits on it for ever.
  logic win_rd_s1;
  logic win_rd_s2;
  logic win_rd_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_s1 <= 1'b0;
      win_rd_s2 <= 1'b0;
      win_rd_s3 <= 1'b0;
    end else begin
      win_rd_s1 <= win_fire && !mbx_buf_win_req.write;
      win_rd_s2 <= win_rd_s1;
      win_rd_s3 <= win_rd_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (host_fire) host_start_s1 <= host_start;
    if (host_rd_s1) host_start_s2 <= host_start_s1;
    if (host_rd_s2) host_rdata_s3 <= host_rotated_s2;
    if (media_rd_s2 || win_rd_s2) media_rdata_s3 <= lane_rdata_s2;
  end

  assign buf_dm_rdata_valid      = host_rd_s3;
  assign buf_dm_rdata            = host_rdata_s3;
  assign buf_ftl_rdata_valid     = media_rd_s3;
  assign buf_ftl_rdata           = media_rdata_s3;
  assign buf_mbx_win_rdata_valid = win_rd_s3;
  assign buf_mbx_win_rdata       = media_rdata_s3;

  // SLOT POOL
  okn_stage_pool #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_pool (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .mbx_buf_wr_limit      (mbx_buf_wr_limit),
      .mbx_buf_ftl_limit     (mbx_buf_ftl_limit),
      .mbx_buf_fw_limit      (mbx_buf_fw_limit),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .dm_buf_free_valid     (dm_buf_free_valid),
      .dm_buf_free           (dm_buf_free),
      .nvme_ftl_grant_valid  (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready  (ftl_nvme_grant_ready),
      .nvme_ftl_grant        (nvme_ftl_grant),
      .ftl_nvme_release_valid(ftl_nvme_release_valid),
      .nvme_ftl_release_ready(nvme_ftl_release_ready),
      .ftl_nvme_release      (ftl_nvme_release),
      .mbx_buf_fw_alloc_valid(mbx_buf_fw_alloc_valid),
      .buf_mbx_fw_alloc_ready(buf_mbx_fw_alloc_ready),
      .buf_mbx_fw_alloc_slot (buf_mbx_fw_alloc_slot),
      .mbx_buf_fw_free_valid (mbx_buf_fw_free_valid),
      .mbx_buf_fw_free       (mbx_buf_fw_free)
  );

endmodule
