// Assertions for the parse and dispatch unit.
module okn_parse_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctrl_all_clear,
    input logic           nvme_ftl_cmd_valid,
    input logic           ftl_nvme_cmd_ready,
    input ftl_cmd_t       nvme_ftl_cmd,
    input logic           parse_mbx_fwd_valid,
    input logic           mbx_parse_fwd_ready,
    input cmd_tag_t       parse_mbx_fwd,
    input logic           parse_cpl_err_valid,
    input logic           cpl_parse_err_ready,
    input tag_status_t    parse_cpl_err,
    input logic           parse_dm_write_valid,
    input logic           dm_parse_write_ready,
    input cmd_tag_t       parse_dm_write,
    input logic           parse_cpl_ctx_valid,
    input cpl_dispatch_t  parse_cpl_ctx,
    input logic           parse_all_xfer_valid,
    input xfer_dispatch_t parse_all_xfer,
    input logic           ftl_push_s4,
    input logic           fwd_push_s4,
    input logic           err_push_s4,
    input logic           dm_push_s4,
    input logic           ftl_push_ready,
    input logic           fwd_push_ready,
    input logic           err_push_ready,
    input logic           dm_push_ready
);

  // Assertions are gated by a flop rather than by rst_n itself, so rst_n stays a pure async reset.
  logic checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking_q || ctrl_all_clear);

  // HANDSHAKES DRIVEN HERE
  a_ftl_hold :
  assert property (nvme_ftl_cmd_valid && !ftl_nvme_cmd_ready |=> nvme_ftl_cmd_valid && $stable(
      nvme_ftl_cmd
  ));
  a_fwd_hold :
  assert property (parse_mbx_fwd_valid && !mbx_parse_fwd_ready |=> parse_mbx_fwd_valid && $stable(
      parse_mbx_fwd
  ));
  a_err_hold :
  assert property (parse_cpl_err_valid && !cpl_parse_err_ready |=> parse_cpl_err_valid && $stable(
      parse_cpl_err
  ));
  a_dm_hold :
  assert property (parse_dm_write_valid && !dm_parse_write_ready |=>
      parse_dm_write_valid && $stable(
      parse_dm_write
  ));

  // TAG QUEUES NEVER FILL
  a_ftl_room :
  assert property (ftl_push_s4 |-> ftl_push_ready);
  a_fwd_room :
  assert property (fwd_push_s4 |-> fwd_push_ready);
  a_err_room :
  assert property (err_push_s4 |-> err_push_ready);
  a_dm_room :
  assert property (dm_push_s4 |-> dm_push_ready);

  // CONTEXT AHEAD OF EVERY QUEUE
  a_ctx_with_push :
  assert property ((ftl_push_s4 || fwd_push_s4 || err_push_s4 || dm_push_s4)
      |-> parse_cpl_ctx_valid);
  a_one_queue :
  assert property ($onehot0({ftl_push_s4, fwd_push_s4, err_push_s4}));
  a_xfer_with_ctx :
  assert property (parse_all_xfer_valid |-> parse_cpl_ctx_valid
      && (parse_all_xfer.tag == parse_cpl_ctx.tag) && !parse_cpl_ctx.ctx.data_done_preset);
  a_dm_is_write :
  assert property (dm_push_s4 |-> ftl_push_s4 && parse_all_xfer_valid
      && (parse_all_xfer.xfer.dir == DIR_TO_DEV));
  a_xfer_length :
  assert property (parse_all_xfer_valid |-> parse_all_xfer.xfer.length != '0
      && 32'(parse_all_xfer.xfer.length) <= MDTS_BYTES);

  // Every tag that enters a queue must have had its context, and only once until it leaves.
  logic [NUM_CMD_TAGS-1:0] ctx_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_seen_q <= '0;
    end else if (ctrl_all_clear) begin
      ctx_seen_q <= '0;
    end else begin
      if (parse_cpl_ctx_valid) begin
        ctx_seen_q[parse_cpl_ctx.tag] <= 1'b1;
      end
      if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready) begin
        ctx_seen_q[nvme_ftl_cmd.tag] <= 1'b0;
      end
      if (parse_mbx_fwd_valid && mbx_parse_fwd_ready) begin
        ctx_seen_q[parse_mbx_fwd] <= 1'b0;
      end
      if (parse_cpl_err_valid && cpl_parse_err_ready) begin
        ctx_seen_q[parse_cpl_err.tag] <= 1'b0;
      end
    end
  end

  a_ctx_not_twice :
  assert property (parse_cpl_ctx_valid |-> !ctx_seen_q[parse_cpl_ctx.tag]);
  a_ftl_after_ctx :
  assert property (nvme_ftl_cmd_valid |-> ctx_seen_q[nvme_ftl_cmd.tag]);
  a_fwd_after_ctx :
  assert property (parse_mbx_fwd_valid |-> ctx_seen_q[parse_mbx_fwd]);
  a_err_after_ctx :
  assert property (parse_cpl_err_valid |-> ctx_seen_q[parse_cpl_err.tag]);

endmodule

bind okn_parse okn_parse_chk #(
    .NUM_CMD_TAGS(NUM_CMD_TAGS)
) u_okn_parse_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_all_clear      (ctrl_all_clear),
    .nvme_ftl_cmd_valid  (nvme_ftl_cmd_valid),
    .ftl_nvme_cmd_ready  (ftl_nvme_cmd_ready),
    .nvme_ftl_cmd        (nvme_ftl_cmd),
    .parse_mbx_fwd_valid (parse_mbx_fwd_valid),
    .mbx_parse_fwd_ready (mbx_parse_fwd_ready),
    .parse_mbx_fwd       (parse_mbx_fwd),
    .parse_cpl_err_valid (parse_cpl_err_valid),
    .cpl_parse_err_ready (cpl_parse_err_ready),
    .parse_cpl_err       (parse_cpl_err),
    .parse_dm_write_valid(parse_dm_write_valid),
    .dm_parse_write_ready(dm_parse_write_ready),
    .parse_dm_write      (parse_dm_write),
    .parse_cpl_ctx_valid (parse_cpl_ctx_valid),
    .parse_cpl_ctx       (parse_cpl_ctx),
    .parse_all_xfer_valid(parse_all_xfer_valid),
    .parse_all_xfer      (parse_all_xfer),
    .ftl_push_s4         (ftl_push_s4),
    .fwd_push_s4         (fwd_push_s4),
    .err_push_s4         (err_push_s4),
    .dm_push_s4          (dm_push_s4),
    .ftl_push_ready      (ftl_push_ready),
    .fwd_push_ready      (fwd_push_ready),
    .err_push_ready      (err_push_ready),
    .dm_push_ready       (dm_push_ready)
);
