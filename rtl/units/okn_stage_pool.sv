// Staging slot pool: free vector, write and FTL slot counts, and the FTL grant register.
module okn_stage_pool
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

    input  logic  mbx_buf_fw_alloc_valid,
    output logic  buf_mbx_fw_alloc_ready,
    output slot_t buf_mbx_fw_alloc_slot,
    input  logic  mbx_buf_fw_free_valid,
    input  slot_t mbx_buf_fw_free
);

  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam logic [COUNT_W-1:0] MIN_WR_LIMIT = COUNT_W'(2);

  typedef logic [COUNT_W-1:0] slot_count_t;

  // STATE
  logic        [NUM_SLOTS-1:0] free_q;
  logic        [NUM_SLOTS-1:0] owner_ftl_q;
  logic        [NUM_SLOTS-1:0] owner_fw_q;
  slot_count_t                 wr_count_q;
  slot_count_t                 ftl_count_q;
  slot_count_t                 fw_count_q;
  slot_count_t                 ftl_cap_q;  // FTL limit less the firmware share
  logic                        ftl_in_share_q;  // FTL within its limit less FW_SLOT_LIMIT
  logic                        grant_valid_q;
  slot_t                       grant_slot_q;
  slot_t                       cand_low_q;  // lowest free slot
  slot_t                       cand_high_q;  // highest free slot
  logic                        cand_any_q;
  logic                        cand_two_q;  // at least two slots free

  // ALLOCATION TO THE DATA MOVER
  slot_count_t                 wr_limit;
  logic                        alloc_fire;
  logic                        alloc_room_new;
  logic                        alloc_room_cont;

  // A new chunk must leave one write slot behind, so a read that crosses into its next chunk can
  // always get that chunk's slot and no set of half-filled slots can wait on each other.
  assign wr_limit = (mbx_buf_wr_limit < MIN_WR_LIMIT) ? MIN_WR_LIMIT : mbx_buf_wr_limit;
  assign alloc_room_cont = cand_any_q && (wr_count_q < wr_limit);
  assign alloc_room_new = cand_two_q && ((wr_count_q + 1'b1) < wr_limit);
  assign buf_dm_alloc_ready = dm_buf_alloc_cont ? alloc_room_cont : alloc_room_new;
  assign buf_dm_alloc_slot = cand_low_q;
  assign alloc_fire = dm_buf_alloc_valid && buf_dm_alloc_ready;

  // ALLOCATION TO FIRMWARE
  // Firmware takes the high candidate ahead of the grant register. It waits while the FTL holds
  // more than its share, so raising FW_SLOT_LIMIT never takes a slot a crossing read needs.
  logic fw_alloc_fire;

  assign buf_mbx_fw_alloc_ready = cand_any_q && (fw_count_q < mbx_buf_fw_limit) &&
      ftl_in_share_q && (!alloc_fire || cand_two_q);
  assign buf_mbx_fw_alloc_slot = cand_high_q;
  assign fw_alloc_fire = mbx_buf_fw_alloc_valid && buf_mbx_fw_alloc_ready;

  // FTL GRANT
  logic grant_load;
  logic grant_fire;

  assign grant_fire = grant_valid_q && ftl_nvme_grant_ready;
  assign grant_load = (!grant_valid_q || grant_fire) && cand_any_q && !fw_alloc_fire &&
      (ftl_count_q < ftl_cap_q) && (!alloc_fire || cand_two_q);
  assign nvme_ftl_grant_valid = grant_valid_q;
  assign nvme_ftl_grant = grant_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_slot_q  <= '0;
    end else if (ctrl_all_clear) begin
      grant_valid_q <= 1'b0;
      grant_slot_q  <= '0;
    end else begin
      if (grant_load || grant_fire) grant_valid_q <= grant_load;
      if (grant_load) grant_slot_q <= cand_high_q;
    end
  end

  // RETURNS
  logic release_fire;

  assign nvme_ftl_release_ready = 1'b1;
  assign release_fire = ftl_nvme_release_valid;

  // FREE VECTOR AND OWNERS
  // A firmware slot goes back only through firmware's own free, and a return of one from the FTL
  // or the data path is ignored.
  logic [NUM_SLOTS-1:0] take_mask;
  logic [NUM_SLOTS-1:0] return_mask;
  logic [NUM_SLOTS-1:0] free_next;
  logic [1:0] wr_returns;
  logic [1:0] ftl_returns;
  logic release_counted;
  logic free_counted;

  assign release_counted = release_fire && !owner_fw_q[ftl_nvme_release];
  assign free_counted = dm_buf_free_valid && !owner_fw_q[dm_buf_free];

  always_comb begin
    take_mask   = '0;
    return_mask = '0;
    wr_returns  = '0;
    ftl_returns = '0;
    if (alloc_fire) take_mask[cand_low_q] = 1'b1;
    if (grant_load || fw_alloc_fire) take_mask[cand_high_q] = 1'b1;
    if (release_counted) begin
      return_mask[ftl_nvme_release] = 1'b1;
      if (owner_ftl_q[ftl_nvme_release]) ftl_returns = ftl_returns + 1'b1;
      else wr_returns = wr_returns + 1'b1;
    end
    if (free_counted) begin
      return_mask[dm_buf_free] = 1'b1;
      if (owner_ftl_q[dm_buf_free]) ftl_returns = ftl_returns + 1'b1;
      else wr_returns = wr_returns + 1'b1;
    end
    if (mbx_buf_fw_free_valid) return_mask[mbx_buf_fw_free] = 1'b1;
    free_next = (free_q & ~take_mask) | return_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q      <= '1;
      owner_ftl_q <= '0;
      owner_fw_q  <= '0;
      wr_count_q  <= '0;
      ftl_count_q <= '0;
      fw_count_q  <= '0;
    end else if (ctrl_all_clear) begin
      free_q      <= '1;
      owner_ftl_q <= '0;
      owner_fw_q  <= '0;
      wr_count_q  <= '0;
      ftl_count_q <= '0;
      fw_count_q  <= '0;
    end else begin
      if (alloc_fire || grant_load || fw_alloc_fire || release_counted || free_counted ||
          mbx_buf_fw_free_valid) begin
        free_q <= free_next;
      end
      if (alloc_fire) owner_ftl_q[cand_low_q] <= 1'b0;
      if (grant_load) owner_ftl_q[cand_high_q] <= 1'b1;
      if (fw_alloc_fire) owner_ftl_q[cand_high_q] <= 1'b0;
      if (mbx_buf_fw_free_valid) owner_fw_q[mbx_buf_fw_free] <= 1'b0;
      if (fw_alloc_fire) owner_fw_q[cand_high_q] <= 1'b1;
      if (alloc_fire || (wr_returns != '0)) begin
        wr_count_q <= wr_count_q + slot_count_t'(alloc_fire) - slot_count_t'(wr_returns);
      end
      if (grant_load || (ftl_returns != '0)) begin
        ftl_count_q <= ftl_count_q + slot_count_t'(grant_load) - slot_count_t'(ftl_returns);
      end
      if (fw_alloc_fire != mbx_buf_fw_free_valid) begin
        fw_count_q <= fw_alloc_fire ? fw_count_q + 1'b1 : fw_count_q - 1'b1;
      end
    end
  end

  // FTL SHARE
  // The cap and the share test come from flops and lag a limit change by a cycle, which the
  // grant register and SLOT_ALLOC can take.
  slot_count_t fw_reserved;
  slot_count_t ftl_cap_next;

  assign fw_reserved  = (fw_count_q > mbx_buf_fw_limit) ? fw_count_q : mbx_buf_fw_limit;
  assign ftl_cap_next = (fw_reserved > mbx_buf_ftl_limit) ? '0 : mbx_buf_ftl_limit - fw_reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_cap_q      <= '0;
      ftl_in_share_q <= 1'b0;
    end else begin
      ftl_cap_q <= ftl_cap_next;
      ftl_in_share_q <= ({1'b0, ftl_count_q} + {1'b0, mbx_buf_fw_limit}) <= {1'b0, mbx_buf_ftl_limit};
    end
  end

  // CANDIDATES
  // The candidates are found from next cycle's free vector and registered, so the find-first
  // stays off the grant and allocation paths.
  slot_t low_next;
  slot_t high_next;

  always_comb begin
    low_next  = '0;
    high_next = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (free_next[slot]) low_next = slot_t'(slot);
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (free_next[slot]) high_next = slot_t'(slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_low_q  <= '0;
      cand_high_q <= '0;
      cand_any_q  <= 1'b0;
      cand_two_q  <= 1'b0;
    end else if (ctrl_all_clear) begin
      cand_low_q  <= '0;
      cand_high_q <= slot_t'(NUM_SLOTS - 1);
      cand_any_q  <= 1'b1;
      cand_two_q  <= NUM_SLOTS > 1;
    end else begin
      cand_low_q  <= low_next;
      cand_high_q <= high_next;
      cand_any_q  <= |free_next;
      cand_two_q  <= (|free_next) && (low_next != high_next);
    end
  end

endmodule
