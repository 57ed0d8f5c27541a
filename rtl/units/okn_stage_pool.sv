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
  slot_count_t                 cont_limit_q;  // write count that crossing reads may reach
  slot_count_t                 ftl_cap_q;  // FTL limit less the firmware share
  logic                        ftl_in_share_q;  // FTL within its limit less FW_SLOT_LIMIT
  logic                        grant_valid_q;
  slot_t                       grant_slot_q;
  slot_t                       cand_low_q;  // lowest free slot
  slot_t                       cand_high_q;  // highest free slot
  logic                        cand_any_q;
  logic                        cand_two_q;  // at least two slots free

  // REGISTERED RETURNS AND LIMITS
  // Returns and limits are used a cycle after they arrive, so the candidate pick below starts
  // from flops. The FTL release keeps its ready high.
  logic                        release_valid_q;
  slot_t                       release_slot_q;
  logic                        dm_free_valid_q;
  slot_t                       dm_free_slot_q;
  logic                        fw_free_valid_q;
  slot_t                       fw_free_slot_q;
  slot_count_t                 wr_limit_q;  // floored at MIN_WR_LIMIT
  slot_count_t                 ftl_limit_q;
  slot_count_t                 fw_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      dm_free_valid_q <= 1'b0;
      fw_free_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      release_valid_q <= 1'b0;
      dm_free_valid_q <= 1'b0;
      fw_free_valid_q <= 1'b0;
    end else begin
      release_valid_q <= ftl_nvme_release_valid;
      dm_free_valid_q <= dm_buf_free_valid;
      fw_free_valid_q <= mbx_buf_fw_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ftl_nvme_release_valid) release_slot_q <= ftl_nvme_release;
    if (dm_buf_free_valid) dm_free_slot_q <= dm_buf_free;
    if (mbx_buf_fw_free_valid) fw_free_slot_q <= mbx_buf_fw_free;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_limit_q  <= MIN_WR_LIMIT;
      ftl_limit_q <= '0;
      fw_limit_q  <= '0;
    end else begin
      wr_limit_q  <= (mbx_buf_wr_limit < MIN_WR_LIMIT) ? MIN_WR_LIMIT : mbx_buf_wr_limit;
      ftl_limit_q <= mbx_buf_ftl_limit;
      fw_limit_q  <= mbx_buf_fw_limit;
    end
  end

  // ALLOCATION TO THE DATA MOVER
  logic alloc_fire;
  logic alloc_room_new;
  logic alloc_room_cont;

  // A new chunk must leave one write slot behind, so a read that crosses into its next chunk can
  // always get that chunk's slot and no set of half-filled slots can wait on each other.
  assign alloc_room_cont = cand_any_q && (wr_count_q < cont_limit_q);
  assign alloc_room_new = cand_two_q && ((wr_count_q + 1'b1) < wr_limit_q);
  assign buf_dm_alloc_ready = dm_buf_alloc_cont ? alloc_room_cont : alloc_room_new;
  assign buf_dm_alloc_slot = cand_low_q;
  assign alloc_fire = dm_buf_alloc_valid && buf_dm_alloc_ready;

  // ALLOCATION TO FIRMWARE
  // Firmware takes the high candidate ahead of the grant register. It waits while the FTL holds
  // more than its share, so raising FW_SLOT_LIMIT never takes a slot a crossing read needs.
  logic fw_alloc_fire;

  assign buf_mbx_fw_alloc_ready = cand_any_q && (fw_count_q < fw_limit_q) &&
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

  assign nvme_ftl_release_ready = 1'b1;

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

  assign release_counted = release_valid_q && !owner_fw_q[release_slot_q];
  assign free_counted = dm_free_valid_q && !owner_fw_q[dm_free_slot_q];

  always_comb begin
    take_mask   = '0;
    return_mask = '0;
    wr_returns  = '0;
    ftl_returns = '0;
    if (alloc_fire) take_mask[cand_low_q] = 1'b1;
    if (grant_load || fw_alloc_fire) take_mask[cand_high_q] = 1'b1;
    if (release_counted) begin
      return_mask[release_slot_q] = 1'b1;
      if (owner_ftl_q[release_slot_q]) ftl_returns = ftl_returns + 1'b1;
      else wr_returns = wr_returns + 1'b1;
    end
    if (free_counted) begin
      return_mask[dm_free_slot_q] = 1'b1;
      if (owner_ftl_q[dm_free_slot_q]) ftl_returns = ftl_returns + 1'b1;
      else wr_returns = wr_returns + 1'b1;
    end
    if (fw_free_valid_q) return_mask[fw_free_slot_q] = 1'b1;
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
          fw_free_valid_q) begin
        free_q <= free_next;
      end
      if (alloc_fire) owner_ftl_q[cand_low_q] <= 1'b0;
      if (grant_load) owner_ftl_q[cand_high_q] <= 1'b1;
      if (fw_alloc_fire) owner_ftl_q[cand_high_q] <= 1'b0;
      if (fw_free_valid_q) owner_fw_q[fw_free_slot_q] <= 1'b0;
      if (fw_alloc_fire) owner_fw_q[cand_high_q] <= 1'b1;
      if (alloc_fire || (wr_returns != '0)) begin
        wr_count_q <= wr_count_q + slot_count_t'(alloc_fire) - slot_count_t'(wr_returns);
      end
      if (grant_load || (ftl_returns != '0)) begin
        ftl_count_q <= ftl_count_q + slot_count_t'(grant_load) - slot_count_t'(ftl_returns);
      end
      if (fw_alloc_fire != fw_free_valid_q) begin
        fw_count_q <= fw_alloc_fire ? fw_count_q + 1'b1 : fw_count_q - 1'b1;
      end
    end
  end

  // CROSSING LIMIT
  // A lowered write limit reaches crossing reads only once fewer slots than it are held. Writes
  // under way keep their carried slots until then, and each needs one more slot per crossing, so
  // cutting them off at the new limit would leave the turn engine waiting for good.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_limit_q <= MIN_WR_LIMIT;
    end else if (ctrl_all_clear || (wr_count_q < wr_limit_q)) begin
      cont_limit_q <= wr_limit_q;
    end
  end

  // FTL SHARE
  // The cap and the share test come from flops and lag a limit change by a cycle, which the
  // grant register and SLOT_ALLOC can take. Both leave out the slots that writes may still take
  // above a lowered limit, so writes, FTL and firmware never need more than the two limits.
  slot_count_t             wr_excess;
  slot_count_t             fw_reserved;
  logic        [COUNT_W:0] ftl_reserved;
  slot_count_t             ftl_cap_next;

  assign wr_excess = (cont_limit_q > wr_limit_q) ? cont_limit_q - wr_limit_q : '0;
  assign fw_reserved = (fw_count_q > fw_limit_q) ? fw_count_q : fw_limit_q;
  assign ftl_reserved = {1'b0, fw_reserved} + {1'b0, wr_excess};
  assign ftl_cap_next = (ftl_reserved > {1'b0, ftl_limit_q}) ? '0 :
      ftl_limit_q - slot_count_t'(ftl_reserved);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_cap_q      <= '0;
      ftl_in_share_q <= 1'b0;
    end else begin
      ftl_cap_q <= ftl_cap_next;
      ftl_in_share_q <= ({2'b0, ftl_count_q} + {2'b0, fw_limit_q} + {2'b0, wr_excess}) <=
          {2'b0, ftl_limit_q};
    end
  end

  // CANDIDATES
  // The next candidates are found from flops for each of the four ways this cycle's takes can
  // fall, and the takes only pick one of them. Only the two current candidates can be taken.
  logic [NUM_SLOTS-1:0] kept;
  logic [NUM_SLOTS-1:0] low_mask;
  logic [NUM_SLOTS-1:0] high_mask;
  logic [NUM_SLOTS-1:0] variant[4];
  slot_t variant_low[4];
  slot_t variant_high[4];
  logic [3:0] variant_any;
  logic [1:0] take_pick;

  assign kept = free_q | return_mask;
  assign low_mask = NUM_SLOTS'(1) << cand_low_q;
  assign high_mask = NUM_SLOTS'(1) << cand_high_q;
  assign variant[0] = kept;
  assign variant[1] = kept & ~low_mask;
  assign variant[2] = kept & ~high_mask;
  assign variant[3] = kept & ~low_mask & ~high_mask;
  assign take_pick = {grant_load || fw_alloc_fire, alloc_fire};

  always_comb begin
    for (int v = 0; v < 4; v++) begin
      variant_low[v]  = '0;
      variant_high[v] = '0;
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        if (variant[v][slot]) variant_low[v] = slot_t'(slot);
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (variant[v][slot]) variant_high[v] = slot_t'(slot);
      end
      variant_any[v] = |variant[v];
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
      cand_low_q  <= variant_low[take_pick];
      cand_high_q <= variant_high[take_pick];
      cand_any_q  <= variant_any[take_pick];
      cand_two_q  <= variant_any[take_pick] && (variant_low[take_pick] != variant_high[take_pick]);
    end
  end

endmodule
