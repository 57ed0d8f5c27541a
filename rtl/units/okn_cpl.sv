// Completion unit with the per-tag join of FTL-done and data-done, status capture and tag release.
module okn_cpl
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    // QUEUE CONFIGURATION AND POINTERS
    input  logic                           ctrl_all_qcfg_valid,
    input  queue_cfg_t                     ctrl_all_qcfg,
    input  logic                           parse_cpl_ctx_valid,
    input  cpl_dispatch_t                  parse_cpl_ctx,
    input  qptr_t         [NUM_QUEUES-1:0] parse_cpl_sq_head,
    input  qptr_t         [NUM_QUEUES-1:0] arb_cpl_cq_head,
    output qptr_t         [NUM_QUEUES-1:0] cpl_arb_cq_tail,

    // COMPLETION SOURCES
    input  logic        ftl_nvme_cpl_valid,
    output logic        nvme_ftl_cpl_ready,
    input  ftl_cpl_t    ftl_nvme_cpl,
    input  logic        parse_cpl_err_valid,
    output logic        cpl_parse_err_ready,
    input  tag_status_t parse_cpl_err,
    input  logic        dm_cpl_done_valid,
    input  tag_status_t dm_cpl_done,
    output logic        cpl_dm_cancel_valid,
    output cmd_tag_t    cpl_dm_cancel,
    input  logic        mbx_cpl_fw_valid,
    output logic        cpl_mbx_fw_ready,
    input  fw_cpl_t     mbx_cpl_fw,
    output logic        cpl_mbx_fw_result_valid,
    output logic        cpl_mbx_fw_refused,

    // CQE WRITE AND B RESPONSES
    output logic     cpl_wr_req_valid,
    input  logic     wr_cpl_req_ready,
    output wr_req_t  cpl_wr_req,
    output logic     cpl_wr_beat_valid,
    input  logic     wr_cpl_beat_ready,
    output wr_beat_t cpl_wr_beat,
    input  logic     wr_cpl_data_rsp_valid,
    input  wr_rsp_t  wr_cpl_data_rsp,
    input  logic     wr_cpl_cqe_rsp_valid,
    input  wr_rsp_t  wr_cpl_cqe_rsp,

    // INTERRUPTS, RELEASE, EVENTS
    output logic         cpl_intr_cqe_valid,
    output vec_t         cpl_intr_cqe_vector,
    output logic         cpl_all_release_valid,
    output tag_release_t cpl_all_release,
    output logic         cpl_mbx_event_valid,
    input  logic         mbx_cpl_event_ready,
    output fw_event_t    cpl_mbx_event,
    output logic         cpl_ctrl_fatal
);

  localparam int unsigned TAG_IDX_W = (NUM_CMD_TAGS > 1) ? $clog2(NUM_CMD_TAGS) : 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned JOIN_CNT_W = $clog2(NUM_CMD_TAGS + 3);

  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [OUT_CNT_W-1:0] occupancy_t;

  typedef enum logic [1:0] {
    ERR_NONE = 2'd0,
    ERR_FTL  = 2'd1,
    ERR_DM   = 2'd2,
    ERR_XFER = 2'd3
  } err_source_e;

  typedef enum logic [1:0] {
    STATUS_CARRIED = 2'd0,
    STATUS_FTL_RAM = 2'd1,
    STATUS_DM_RAM  = 2'd2
  } status_sel_e;

  typedef struct packed {
    status_sel_e  sel;
    nvme_status_t carried;
  } status_pick_t;

  typedef struct packed {
    qid_t        sqid;
    qid_t        cqid;
    logic [15:0] cid;
  } cpl_context_t;

  typedef struct packed {
    qid_t        sqid;
    logic [15:0] cid;
  } late_context_t;

  localparam nvme_status_t STATUS_XFER_ERROR = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'd0,
      sct: SCT_GENERIC,
      sc: SC_DATA_XFER_ERROR
  };

  // DNR, More and CRD do not make a status an error.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_error(input nvme_status_t status);
    return (status.sct != SCT_GENERIC) || (status.sc != SC_SUCCESS);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_idx_t tag_index(input cmd_tag_t tag);
    return tag[TAG_IDX_W-1:0];
  endfunction

  // The first error recorded wins. Same-cycle arrivals rank FTL, then data mover, then B.
  function automatic status_pick_t pick_status(input err_source_e recorded, input logic ftl_hit,
                                               input nvme_status_t ftl_status, input logic dm_hit,
                                               input nvme_status_t dm_status, input logic b_hit);
    status_pick_t pick;
    pick.sel     = STATUS_CARRIED;
    pick.carried = STATUS_SUCCESS;
    case (recorded)
      ERR_FTL:  pick.sel = STATUS_FTL_RAM;
      ERR_DM:   pick.sel = STATUS_DM_RAM;
      ERR_XFER: pick.carried = STATUS_XFER_ERROR;
      default: begin
        if (ftl_hit) pick.carried = ftl_status;
        else if (dm_hit) pick.carried = dm_status;
        else if (b_hit) pick.carried = STATUS_XFER_ERROR;
      end
    endcase
    return pick;
  endfunction

  // INPUT STAGE
  occupancy_t                       occupancy_q;
  logic                             pipeline_room;
  logic                             ftl_accept;
  logic                             fw_accept;
  logic                             err_accept;
  logic                             ftl_valid_s1;
  ftl_cpl_t                         ftl_s1;
  logic                             dm_valid_s1;
  tag_status_t                      dm_s1;
  logic                             direct_valid_s1;
  logic                             direct_fw_s1;
  cmd_tag_t                         direct_tag_s1;
  nvme_status_t                     direct_status_s1;
  logic          [            31:0] direct_dw0_s1;
  logic                             bdata_valid_s1;
  cmd_tag_t                         bdata_tag_s1;
  tag_idx_t                         ftl_in_idx;
  tag_idx_t                         dm_in_idx;
  tag_idx_t                         bdata_in_idx;
  logic                             ftl_data_done_read;
  logic                             ftl_dm_match_read;
  logic                             dm_ftl_done_read;
  logic                             bdata_built_read;
  logic                             bdata_reported_read;
  logic                             ftl_data_done_s1;
  logic                             ftl_dm_match_s1;
  logic                             dm_ftl_done_s1;
  logic                             bdata_built_s1;
  logic                             bdata_reported_s1;

  // JOIN STATE
  logic          [NUM_CMD_TAGS-1:0] ftl_done_q;
  logic          [NUM_CMD_TAGS-1:0] data_done_q;
  logic          [NUM_CMD_TAGS-1:0] built_q;
  logic          [NUM_CMD_TAGS-1:0] late_q;
  err_source_e   [NUM_CMD_TAGS-1:0] err_src_q;
  tag_idx_t                         ftl_idx;
  tag_idx_t                         dm_idx;
  tag_idx_t                         bdata_idx;
  tag_idx_t                         dispatch_idx;
  logic                             ftl_error;
  logic                             dm_error;
  logic                             dm_same_ftl;
  logic                             ftl_data_done;
  logic                             ftl_fire;
  logic                             dm_fire;
  logic                             ftl_cancel;

  // ENTRY INTO THE BUILD PIPELINE
  logic                             join_pop_valid;
  cmd_tag_t                         join_pop_tag;
  logic                             join_push;
  // The queues cannot fill, so these are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             join_push_ready;
  logic          [  JOIN_CNT_W-1:0] join_count;
  logic                             late_push_ready;
  logic          [  JOIN_CNT_W-1:0] late_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             dm_slot;
  logic                             entry_from_pop;
  logic                             entry_from_dm;
  logic                             entry_valid;
  logic                             entry_fw;
  cmd_tag_t                         entry_tag;
  status_pick_t                     entry_pick;
  logic          [            31:0] entry_dw0;
  status_pick_t                     ftl_pick;
  status_pick_t                     dm_pick;
  status_pick_t                     pop_pick;
  logic                             bdata_late_new;

  // STATUS AND CONTEXT READ
  logic                             entry_valid_s2;
  logic                             entry_fw_s2;
  cmd_tag_t                         entry_tag_s2;
  status_pick_t                     entry_pick_s2;
  logic          [            31:0] entry_dw0_s2;
  cpl_context_t                     context_write;
  cpl_context_t                     context_read;
  nvme_status_t                     ftl_status_read;
  nvme_status_t                     dm_status_read;
  nvme_status_t                     status_s2;
  logic                             build_valid_s3;
  logic                             build_fw_s3;
  cmd_tag_t                         build_tag_s3;
  cpl_context_t                     build_context_s3;
  nvme_status_t                     build_status_s3;
  logic          [            31:0] build_dw0_s3;
  logic                             cq_join_drop;
  logic                             cq_join_sent;

  // LATE ERRORS AND RELEASE
  late_context_t                    late_write;
  late_context_t                    late_read;
  logic                             late_valid_s2;
  late_context_t                    late_pop;
  qid_t                             release_sqid;
  logic                             release_valid_s1;
  cmd_tag_t                         release_tag_s1;
  logic                             release_error_s1;

  // INPUT STAGE
  // One FTL, firmware or parse completion per cycle, and only while the output queue has room
  // for it and for one completion already in the join. A firmware or parse completion that
  // loses to the FTL, or finds no room, waits in its own holding register. Its ready then
  // depends on that register alone, so no other source's valid reaches it.
  logic                             fw_held_q;
  fw_cpl_t                          fw_held;
  logic                             err_held_q;
  tag_status_t                      err_held;
  logic                             fw_in_valid;
  fw_cpl_t                          fw_in;
  logic                             err_in_valid;
  tag_status_t                      err_in;

  assign pipeline_room = (occupancy_q < occupancy_t'(OUT_DEPTH - 1));
  assign nvme_ftl_cpl_ready = pipeline_room;
  assign cpl_mbx_fw_ready = !fw_held_q;
  assign cpl_parse_err_ready = !err_held_q;
  assign fw_in_valid = fw_held_q || mbx_cpl_fw_valid;
  assign fw_in = fw_held_q ? fw_held : mbx_cpl_fw;
  assign err_in_valid = err_held_q || parse_cpl_err_valid;
  assign err_in = err_held_q ? err_held : parse_cpl_err;
  assign ftl_accept = ftl_nvme_cpl_valid && nvme_ftl_cpl_ready;
  assign fw_accept = fw_in_valid && pipeline_room && !ftl_nvme_cpl_valid;
  assign err_accept = err_in_valid && pipeline_room && !ftl_nvme_cpl_valid && !fw_in_valid;

  // A completion taken in the cycle of ctrl_all_clear is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_held_q  <= 1'b0;
      err_held_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      fw_held_q  <= 1'b0;
      err_held_q <= 1'b0;
    end else begin
      if (fw_in_valid || fw_held_q) fw_held_q <= fw_in_valid && !fw_accept;
      if (err_in_valid || err_held_q) err_held_q <= err_in_valid && !err_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (!fw_held_q && mbx_cpl_fw_valid) fw_held <= mbx_cpl_fw;
    if (!err_held_q && parse_cpl_err_valid) err_held <= parse_cpl_err;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_valid_s1    <= 1'b0;
      dm_valid_s1     <= 1'b0;
      direct_valid_s1 <= 1'b0;
      bdata_valid_s1  <= 1'b0;
    end else if (ctrl_all_clear) begin
      ftl_valid_s1    <= 1'b0;
      dm_valid_s1     <= 1'b0;
      direct_valid_s1 <= 1'b0;
      bdata_valid_s1  <= 1'b0;
    end else begin
      ftl_valid_s1 <= ftl_accept;
      dm_valid_s1 <= dm_cpl_done_valid;
      direct_valid_s1 <= fw_accept || err_accept;
      bdata_valid_s1  <= wr_cpl_data_rsp_valid && !wr_cpl_data_rsp.discard
          && wr_cpl_data_rsp.resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (ftl_accept) begin
      ftl_s1 <= ftl_nvme_cpl;
    end
    if (dm_cpl_done_valid) begin
      dm_s1 <= dm_cpl_done;
    end
    if (fw_accept || err_accept) begin
      direct_fw_s1     <= fw_accept;
      direct_tag_s1    <= fw_accept ? fw_in.tag : err_in.tag;
      direct_status_s1 <= fw_accept ? fw_in.status : err_in.status;
      direct_dw0_s1    <= fw_accept ? fw_in.dw0 : '0;
    end
    if (wr_cpl_data_rsp_valid) begin
      bdata_tag_s1 <= wr_cpl_data_rsp.tag;
    end
  end

  // JOIN BITS READ AHEAD
  // The join bits of each arriving tag are read here, a cycle before the join uses them, so the
  // 1024-way read is off the join's path. The join's own writes of this cycle are merged in.
  assign ftl_in_idx = tag_index(ftl_nvme_cpl.tag);
  assign dm_in_idx = tag_index(dm_cpl_done.tag);
  assign bdata_in_idx = tag_index(wr_cpl_data_rsp.tag);
  assign ftl_data_done_read = data_done_q[ftl_in_idx]
      || (dm_valid_s1 && (dm_s1.tag == ftl_nvme_cpl.tag));
  assign ftl_dm_match_read = (ftl_nvme_cpl.tag == dm_cpl_done.tag);
  assign dm_ftl_done_read = ftl_done_q[dm_in_idx]
      || (ftl_valid_s1 && (ftl_s1.tag == dm_cpl_done.tag));
  assign bdata_built_read = built_q[bdata_in_idx]
      || (entry_valid_s2 && !entry_fw_s2 && (entry_tag_s2 == wr_cpl_data_rsp.tag))
      || (entry_valid && !entry_fw && (entry_tag == wr_cpl_data_rsp.tag));
  assign bdata_reported_read = late_q[bdata_in_idx]
      || (bdata_late_new && (bdata_tag_s1 == wr_cpl_data_rsp.tag));

  always_ff @(posedge clk) begin
    if (ftl_accept) begin
      ftl_data_done_s1 <= ftl_data_done_read;
      ftl_dm_match_s1  <= ftl_dm_match_read;
    end
    if (dm_cpl_done_valid) begin
      dm_ftl_done_s1 <= dm_ftl_done_read;
    end
    if (wr_cpl_data_rsp_valid) begin
      bdata_built_s1    <= bdata_built_read;
      bdata_reported_s1 <= bdata_reported_read;
    end
  end

  // JOIN
  assign ftl_idx = tag_index(ftl_s1.tag);
  assign dm_idx = tag_index(dm_s1.tag);
  assign bdata_idx = tag_index(bdata_tag_s1);
  assign dispatch_idx = tag_index(parse_cpl_ctx.tag);
  assign ftl_error = is_error(ftl_s1.status);
  assign dm_error = is_error(dm_s1.status);
  assign dm_same_ftl = dm_valid_s1 && ftl_valid_s1 && ftl_dm_match_s1;
  assign ftl_data_done = ftl_data_done_s1 || dm_same_ftl;
  assign ftl_fire = ftl_valid_s1 && ftl_data_done;
  assign dm_fire = dm_valid_s1 && dm_ftl_done_s1;
  assign ftl_cancel = ftl_valid_s1 && ftl_error && !ftl_data_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_done_q  <= '0;
      data_done_q <= '0;
      built_q     <= '0;
      late_q      <= '0;
    end else if (ctrl_all_clear) begin
      ftl_done_q  <= '0;
      data_done_q <= '0;
      built_q     <= '0;
      late_q      <= '0;
    end else begin
      if (parse_cpl_ctx_valid) begin
        ftl_done_q[dispatch_idx]  <= 1'b0;
        data_done_q[dispatch_idx] <= parse_cpl_ctx.ctx.data_done_preset;
        built_q[dispatch_idx]     <= 1'b0;
        late_q[dispatch_idx]      <= 1'b0;
      end
      if (bdata_late_new) begin
        late_q[bdata_idx] <= 1'b1;
      end
      if (dm_valid_s1) begin
        data_done_q[dm_idx] <= 1'b1;
      end
      if (ftl_valid_s1) begin
        ftl_done_q[ftl_idx] <= 1'b1;
      end
      // Set a cycle after entry, from a registered tag, to keep the decode off the entry path.
      if (entry_valid_s2 && !entry_fw_s2) begin
        built_q[tag_index(entry_tag_s2)] <= 1'b1;
      end
    end
  end

  // FIRST ERROR SOURCE
  // Each tag tests its own source bits, so no 1024-way read feeds these writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_src_q <= '0;
    end else if (ctrl_all_clear) begin
      err_src_q <= '0;
    end else begin
      for (int t = 0; t < NUM_CMD_TAGS; t++) begin
        if (parse_cpl_ctx_valid && (dispatch_idx == tag_idx_t'(t))) begin
          err_src_q[t] <= ERR_NONE;
        end else if (err_src_q[t] == ERR_NONE) begin
          if (ftl_valid_s1 && ftl_error && (ftl_idx == tag_idx_t'(t))) begin
            err_src_q[t] <= ERR_FTL;
          end else if (dm_valid_s1 && dm_error && (dm_idx == tag_idx_t'(t))) begin
            err_src_q[t] <= ERR_DM;
          end else if (bdata_valid_s1 && !bdata_built_s1 && (bdata_idx == tag_idx_t'(t))) begin
            err_src_q[t] <= ERR_XFER;
          end
        end
      end
    end
  end

  // Joins completed by the data mover wait here when the entry slot is taken.
  okn_fifo_ram #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_join_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(join_push),
      .push_ready(join_push_ready),
      .push_data (dm_s1.tag),
      .pop_valid (join_pop_valid),
      .pop_ready (entry_from_pop),
      .pop_data  (join_pop_tag),
      .count     (join_count)
  );

  // ENTRY
  assign dm_slot = !ftl_fire && !direct_valid_s1 && (occupancy_q < occupancy_t'(OUT_DEPTH));
  assign entry_from_pop = join_pop_valid && dm_slot;
  assign entry_from_dm = dm_fire && !join_pop_valid && dm_slot;
  assign join_push = dm_fire && !entry_from_dm;
  assign entry_valid = ftl_fire || direct_valid_s1 || entry_from_pop || entry_from_dm;

  assign ftl_pick = pick_status(
      err_src_q[ftl_idx],
      ftl_error,
      ftl_s1.status,
      dm_same_ftl && dm_error,
      dm_s1.status,
      bdata_valid_s1 && (bdata_tag_s1 == ftl_s1.tag)
  );
  assign dm_pick = pick_status(
      err_src_q[dm_idx],
      1'b0,
      ftl_s1.status,
      dm_error,
      dm_s1.status,
      bdata_valid_s1 && (bdata_tag_s1 == dm_s1.tag)
  );
  assign pop_pick = pick_status(
      err_src_q[tag_index(
          join_pop_tag
      )],
      1'b0,
      ftl_s1.status,
      1'b0,
      dm_s1.status,
      bdata_valid_s1 && (bdata_tag_s1 == join_pop_tag)
  );

  always_comb begin
    entry_fw   = 1'b0;
    entry_dw0  = '0;
    entry_tag  = dm_s1.tag;
    entry_pick = dm_pick;
    if (ftl_fire) begin
      entry_tag  = ftl_s1.tag;
      entry_pick = ftl_pick;
    end else if (direct_valid_s1) begin
      entry_fw           = direct_fw_s1;
      entry_dw0          = direct_dw0_s1;
      entry_tag          = direct_tag_s1;
      entry_pick.sel     = STATUS_CARRIED;
      entry_pick.carried = direct_status_s1;
    end else if (entry_from_pop) begin
      entry_tag  = join_pop_tag;
      entry_pick = pop_pick;
    end
  end

  // A data-write error on a tag whose CQE is already built becomes a late-error event.
  assign bdata_late_new = bdata_valid_s1 && bdata_built_s1 && !bdata_reported_s1;

  // CONTEXT AND STATUS RAMS
  assign context_write.sqid = parse_cpl_ctx.ctx.sqid;
  assign context_write.cqid = parse_cpl_ctx.ctx.cqid;
  assign context_write.cid = parse_cpl_ctx.ctx.cid;
  assign late_write.sqid = parse_cpl_ctx.ctx.sqid;
  assign late_write.cid = parse_cpl_ctx.ctx.cid;

  okn_ram_1r1w #(
      .WIDTH($bits(cpl_context_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_context_ram (
      .clk    (clk),
      .wr_en  (parse_cpl_ctx_valid),
      .wr_addr(dispatch_idx),
      .wr_data(context_write),
      .rd_en  (entry_valid),
      .rd_addr(tag_index(entry_tag)),
      .rd_data(context_read)
  );

  okn_ram_1r1w #(
      .WIDTH($bits(nvme_status_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_ftl_status_ram (
      .clk    (clk),
      .wr_en  (ftl_valid_s1),
      .wr_addr(ftl_idx),
      .wr_data(ftl_s1.status),
      .rd_en  (entry_valid),
      .rd_addr(tag_index(entry_tag)),
      .rd_data(ftl_status_read)
  );

  okn_ram_1r1w #(
      .WIDTH($bits(nvme_status_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_dm_status_ram (
      .clk    (clk),
      .wr_en  (dm_valid_s1),
      .wr_addr(dm_idx),
      .wr_data(dm_s1.status),
      .rd_en  (entry_valid),
      .rd_addr(tag_index(entry_tag)),
      .rd_data(dm_status_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_s2 <= 1'b0;
      late_valid_s2  <= 1'b0;
    end else if (ctrl_all_clear) begin
      entry_valid_s2 <= 1'b0;
      late_valid_s2  <= 1'b0;
    end else begin
      entry_valid_s2 <= entry_valid;
      late_valid_s2  <= bdata_late_new;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      entry_fw_s2   <= entry_fw;
      entry_tag_s2  <= entry_tag;
      entry_pick_s2 <= entry_pick;
      entry_dw0_s2  <= entry_dw0;
    end
  end

  // STATUS SELECT
  always_comb begin
    case (entry_pick_s2.sel)
      STATUS_FTL_RAM: status_s2 = ftl_status_read;
      STATUS_DM_RAM:  status_s2 = dm_status_read;
      default:        status_s2 = entry_pick_s2.carried;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_s3 <= 1'b0;
    end else if (ctrl_all_clear) begin
      build_valid_s3 <= 1'b0;
    end else begin
      build_valid_s3 <= entry_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid_s2) begin
      build_fw_s3      <= entry_fw_s2;
      build_tag_s3     <= entry_tag_s2;
      build_context_s3 <= context_read;
      build_status_s3  <= status_s2;
      build_dw0_s3     <= entry_dw0_s2;
    end
  end

  // OCCUPANCY OF THE BUILD PIPELINE AND OUTPUT QUEUE
  // A CQE sent or dropped leaves the count a cycle late, from flops, which keeps the CQ head
  // compare and the AW ready off it. The count is high by one for that cycle at most, which
  // can only hold back an entry.
  logic [1:0] occupancy_leave_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      occupancy_leave_q <= '0;
    end else if (ctrl_all_clear) begin
      occupancy_q <= '0;
      occupancy_leave_q <= '0;
    end else begin
      if (entry_valid || (occupancy_leave_q != '0)) begin
        occupancy_q <= occupancy_q + occupancy_t'(entry_valid) - occupancy_t'(occupancy_leave_q);
      end
      if (cq_join_drop || cq_join_sent || (occupancy_leave_q != '0)) begin
        occupancy_leave_q <= 2'(cq_join_drop) + 2'(cq_join_sent);
      end
    end
  end

  // CQ STATE AND CQE WRITE
  okn_cpl_cq #(
      .NUM_QUEUES(NUM_QUEUES),
      .OUT_DEPTH (OUT_DEPTH)
  ) u_cq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .join_cq_early_valid    (entry_valid_s2),
      .join_cq_early_cqid     (context_read.cqid),
      .join_cq_valid          (build_valid_s3),
      .join_cq_firmware       (build_fw_s3),
      .join_cq_tag            (build_tag_s3),
      .join_cq_sqid           (build_context_s3.sqid),
      .join_cq_cqid           (build_context_s3.cqid),
      .join_cq_cid            (build_context_s3.cid),
      .join_cq_status         (build_status_s3),
      .join_cq_dw0            (build_dw0_s3),
      .cq_join_drop           (cq_join_drop),
      .cq_join_sent           (cq_join_sent),
      .parse_cpl_sq_head      (parse_cpl_sq_head),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .cpl_mbx_fw_result_valid(cpl_mbx_fw_result_valid),
      .cpl_mbx_fw_refused     (cpl_mbx_fw_refused),
      .cpl_wr_req_valid       (cpl_wr_req_valid),
      .wr_cpl_req_ready       (wr_cpl_req_ready),
      .cpl_wr_req             (cpl_wr_req),
      .cpl_wr_beat_valid      (cpl_wr_beat_valid),
      .wr_cpl_beat_ready      (wr_cpl_beat_ready),
      .cpl_wr_beat            (cpl_wr_beat),
      .cpl_intr_cqe_valid     (cpl_intr_cqe_valid),
      .cpl_intr_cqe_vector    (cpl_intr_cqe_vector)
  );

  // DATA MOVER CANCEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_dm_cancel_valid <= 1'b0;
    end else if (ctrl_all_clear) begin
      cpl_dm_cancel_valid <= 1'b0;
    end else begin
      cpl_dm_cancel_valid <= ftl_cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (ftl_cancel) begin
      cpl_dm_cancel <= ftl_s1.tag;
    end
  end

  // LATE ERROR EVENTS
  okn_ram_1r1w #(
      .WIDTH($bits(late_context_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_late_ram (
      .clk    (clk),
      .wr_en  (parse_cpl_ctx_valid),
      .wr_addr(dispatch_idx),
      .wr_data(late_write),
      .rd_en  (bdata_late_new),
      .rd_addr(bdata_idx),
      .rd_data(late_read)
  );

  okn_fifo_ram #(
      .WIDTH($bits(late_context_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_late_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(late_valid_s2),
      .push_ready(late_push_ready),
      .push_data (late_read),
      .pop_valid (cpl_mbx_event_valid),
      .pop_ready (mbx_cpl_event_ready),
      .pop_data  (late_pop),
      .count     (late_count)
  );

  assign cpl_mbx_event.kind = EVT_LATE_ERROR;
  assign cpl_mbx_event.data = {late_pop.sqid, late_pop.cid};

  // TAG RELEASE ON THE CQE B
  okn_ram_1r1w #(
      .WIDTH(QID_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_release_ram (
      .clk    (clk),
      .wr_en  (parse_cpl_ctx_valid),
      .wr_addr(dispatch_idx),
      .wr_data(parse_cpl_ctx.ctx.sqid),
      .rd_en  (wr_cpl_cqe_rsp_valid),
      .rd_addr(tag_index(wr_cpl_cqe_rsp.tag)),
      .rd_data(release_sqid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      release_valid_s1 <= 1'b0;
    end else begin
      release_valid_s1 <= wr_cpl_cqe_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_cpl_cqe_rsp_valid) begin
      release_tag_s1   <= wr_cpl_cqe_rsp.tag;
      release_error_s1 <= wr_cpl_cqe_rsp.resp[1] && !wr_cpl_cqe_rsp.discard;
    end
  end

  assign cpl_all_release_valid = release_valid_s1;
  assign cpl_all_release.tag = release_tag_s1;
  assign cpl_all_release.sqid = release_sqid;
  assign cpl_ctrl_fatal = release_valid_s1 && release_error_s1;

endmodule
