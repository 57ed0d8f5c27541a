// Assertions on the data mover handshakes, read tags and chunk records.
module okn_data_mover_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_DATA_READ_TAGS = 64,
    parameter int unsigned NUM_GROUPS = 64
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          ctrl_all_clear,
    input logic                                          dm_prp_req_valid,
    input logic                                          prp_dm_req_ready,
    input prp_req_t                                      dm_prp_req,
    input logic                                          dm_rd_req_valid,
    input logic                                          rd_dm_req_ready,
    input rd_req_t                                       dm_rd_req,
    input logic                                          dm_rd_rsp_ready,
    input logic                                          dm_wr_req_valid,
    input logic                                          wr_dm_req_ready,
    input wr_req_t                                       dm_wr_req,
    input logic                                          dm_wr_beat_valid,
    input logic                                          wr_dm_beat_ready,
    input wr_beat_t                                      dm_wr_beat,
    input logic                                          dm_buf_req_valid,
    input logic                                          buf_dm_req_ready,
    input buf_host_req_t                                 dm_buf_req,
    input logic                                          dm_buf_alloc_valid,
    input logic                                          dm_buf_alloc_cont,
    input logic                                          buf_dm_alloc_ready,
    input logic                                          nvme_ftl_wr_post_valid,
    input logic                                          ftl_nvme_wr_post_ready,
    input ftl_wr_post_t                                  nvme_ftl_wr_post,
    input logic                                          done_load,
    input cmd_tag_t                                      done_load_tag,
    input logic                                          done_valid_q,
    input cmd_tag_t                                      done_tag_q,
    input logic                                          parse_all_xfer_valid,
    input cmd_tag_t                                      parse_xfer_tag,
    input logic                                          parse_dm_write_valid,
    input cmd_tag_t                                      parse_dm_write,
    input logic                                          dispatch_valid_q,
    input cmd_tag_t                                      dispatch_tag_q,
    input xfer_dir_e                                     dispatch_dir_q,
    input logic                                          host_ctx_rd_en,
    input cmd_tag_t                                      host_ctx_rd_tag,
    input logic                                          turn_task_q,
    input logic                                          turn_ctx_task,
    input logic          [        NUM_CMD_TAGS-1:0]      tag_active_q,
    input logic          [  NUM_DATA_READ_TAGS-1:0]      rtag_free_q,
    input logic                                          rtag_release,
    input rd_tag_t                                       rtag_release_tag,
    input logic          [           MAX_SLOTS-1:0]      rec_busy_q,
    input logic          [           MAX_SLOTS-1:0][3:0] rec_pending_q,
    input logic                                          land_valid,
    input slot_t                                         land_slot_first,
    input logic                                          meta_push,
    input logic                                          meta_push_ready,
    input logic                                          data_push,
    input logic                                          data_push_ready,
    input logic                                          return_push_ready,
    input logic                                          land_push,
    input logic                                          land_push_ready,
    input logic                                          prp_rsp_valid,
    input logic                                          prp_side_valid,
    input logic                                          ftl_nvme_rd_post_valid,
    input logic                                          nvme_ftl_rd_post_ready,
    input cmd_tag_t                                      rd_post_tag,
    input logic          [        NUM_CMD_TAGS-1:0]      tag_cancel_q,
    input logic                                          cancel_accept,
    input cmd_tag_t                                      cpl_dm_cancel,
    input logic                                          cpl_dm_cancel_valid,
    input logic                                          ftl_nvme_cpl_valid,
    input logic                                          nvme_ftl_cpl_ready,
    input cmd_tag_t                                      ftl_nvme_cpl_tag,
    input logic          [            NUM_GROUPS:0]      sched_busy_q,
    input logic                                          sched_pop_fire,
    input logic          [$clog2(NUM_GROUPS+1)-1:0]      sched_pop_member,
    input cmd_tag_t                                      sched_pop_tag,
    input cmd_tag_t      [            NUM_GROUPS:0]      sched_head_q
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned RTAG_IDX_W = $clog2(NUM_DATA_READ_TAGS);
  localparam int unsigned RSP_STALL_LIMIT = 32;

  // HANDSHAKES HOLD UNTIL TAKEN
  a_prp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_prp_req_valid && !prp_dm_req_ready |=> dm_prp_req_valid && $stable(
      dm_prp_req
  ));

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_rd_req_valid && !rd_dm_req_ready |=> dm_rd_req_valid && $stable(
      dm_rd_req
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_wr_req_valid && !wr_dm_req_ready |=> dm_wr_req_valid && $stable(
      dm_wr_req
  ));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_wr_beat_valid && !wr_dm_beat_ready |=> dm_wr_beat_valid && $stable(
      dm_wr_beat
  ));

  a_buf_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_buf_req_valid && !buf_dm_req_ready |=> dm_buf_req_valid && $stable(
      dm_buf_req
  ));

  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_buf_alloc_valid && !buf_dm_alloc_ready |=>
      dm_buf_alloc_valid && $stable(
      dm_buf_alloc_cont
  ));

  a_post_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      nvme_ftl_wr_post_valid && !ftl_nvme_wr_post_ready |=>
      nvme_ftl_wr_post_valid && $stable(
      nvme_ftl_wr_post
  ));

  // R CHANNEL STALLS ARE SHORT
  logic [$clog2(RSP_STALL_LIMIT+1)-1:0] rsp_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_stall_q <= '0;
    else rsp_stall_q <= dm_rd_rsp_ready ? '0 : rsp_stall_q + 1'b1;
  end

  a_rsp_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_stall_q < ($clog2(
      RSP_STALL_LIMIT + 1
  ))'(RSP_STALL_LIMIT));

  // READ TAGS
  a_rtag_free_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      dm_rd_req_valid && rd_dm_req_ready |-> rtag_free_q[dm_rd_req.tag[RTAG_IDX_W-1:0]]);

  a_rtag_busy_on_release :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      rtag_release |-> !rtag_free_q[rtag_release_tag[RTAG_IDX_W-1:0]]);

  // CREDIT-SIZED FIFOS NEVER OVERFLOW
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      meta_push |-> meta_push_ready && return_push_ready);

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      data_push |-> data_push_ready);

  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      land_push |-> land_push_ready);

  a_prp_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      prp_rsp_valid |-> prp_side_valid);

  // CHUNK RECORDS
  a_land_on_busy_record :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      land_valid |-> rec_busy_q[land_slot_first] && (rec_pending_q[land_slot_first] != '0));

  // DONE ONCE PER COMMAND
  // The active bit clears a cycle after the load, so a second load in that cycle is checked
  // against the output register.
  a_done_active :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      done_load |-> tag_active_q[done_load_tag[TAG_IDX_W-1:0]] &&
      !(done_valid_q && (done_tag_q == done_load_tag)));

  // DISPATCH REGISTER
  // Parse must send the FTL command and the Write enqueue of a tag after its dispatch cycle, and
  // okn_cpl cancels a tag no sooner than three cycles after it. Otherwise a context or group
  // read, or the cancel's active test, would meet the write of the dispatch register.
  a_rd_post_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      ftl_nvme_rd_post_valid && parse_all_xfer_valid |-> rd_post_tag != parse_xfer_tag);

  a_write_enq_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      parse_dm_write_valid && parse_all_xfer_valid |-> parse_dm_write != parse_xfer_tag);

  a_ctx_read_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      host_ctx_rd_en && dispatch_valid_q && (dispatch_dir_q == DIR_TO_HOST) |->
      host_ctx_rd_tag != dispatch_tag_q);

  a_dev_ctx_read_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      sched_pop_fire && dispatch_valid_q && (dispatch_dir_q == DIR_TO_DEV) |->
      sched_pop_tag != dispatch_tag_q);

  a_cancel_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      cpl_dm_cancel_valid && dispatch_valid_q |-> cpl_dm_cancel != dispatch_tag_q);

  // A turn's task flag from the scheduler matches the context written at dispatch. The context
  // is read at the pop and returns in the next cycle.
  a_turn_task_matches :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      sched_pop_fire |=> turn_task_q == turn_ctx_task);

  // An FTL error completion ends a Read, so no chunk of it may be posted after the cancel.
  // Such a post would be planned again and give the tag a second done.
  a_no_post_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      ftl_nvme_rd_post_valid && nvme_ftl_rd_post_ready |->
      !tag_cancel_q[rd_post_tag[TAG_IDX_W-1:0]] &&
      !(cancel_accept && (cpl_dm_cancel == rd_post_tag)));

  // No Write post is newly offered after the FTL completion of its tag. A post already waiting
  // when the completion is taken may still go. Later cycles are covered by the cancel bit.
  logic                           wr_post_waiting_q;
  logic     [CPL_CANCEL_LEAD-1:0] cpl_taken_valid_q;
  cmd_tag_t [CPL_CANCEL_LEAD-1:0] cpl_taken_tag_q;
  logic                           wr_post_after_cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_post_waiting_q <= 1'b0;
      cpl_taken_valid_q <= '0;
    end else begin
      wr_post_waiting_q <= nvme_ftl_wr_post_valid && !ftl_nvme_wr_post_ready;
      cpl_taken_valid_q <= {
        cpl_taken_valid_q[CPL_CANCEL_LEAD-2:0], ftl_nvme_cpl_valid && nvme_ftl_cpl_ready
      };
    end
  end

  always_ff @(posedge clk) begin
    cpl_taken_tag_q <= {cpl_taken_tag_q[CPL_CANCEL_LEAD-2:0], ftl_nvme_cpl_tag};
  end

  always_comb begin
    wr_post_after_cpl = tag_cancel_q[nvme_ftl_wr_post.tag[TAG_IDX_W-1:0]];
    for (int i = 0; i < CPL_CANCEL_LEAD; i++) begin
      if (cpl_taken_valid_q[i] && (cpl_taken_tag_q[i] == nvme_ftl_wr_post.tag)) begin
        wr_post_after_cpl = 1'b1;
      end
    end
  end

  a_no_wr_post_after_cpl :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      nvme_ftl_wr_post_valid && !wr_post_waiting_q |-> !wr_post_after_cpl);

  // WRITE TURNS IN ROUND ROBIN ORDER
  // The groups and then the firmware task list take turns. The expected member is searched from
  // the member after the last one served, as a plain loop.
  localparam int unsigned NUM_MEMBERS = NUM_GROUPS + 1;

  int unsigned turn_from_q;
  int unsigned turn_expected;
  logic        turn_expected_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_from_q <= 0;
    else if (ctrl_all_clear) turn_from_q <= 0;
    else if (sched_pop_fire) turn_from_q <= (int'(sched_pop_member) + 1) % NUM_MEMBERS;
  end

  always_comb begin
    turn_expected = 0;
    turn_expected_busy = 1'b0;
    for (int i = NUM_MEMBERS - 1; i >= 0; i--) begin
      if (sched_busy_q[(turn_from_q+i)%NUM_MEMBERS]) begin
        turn_expected = (turn_from_q + i) % NUM_MEMBERS;
        turn_expected_busy = 1'b1;
      end
    end
  end

  a_turn_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      sched_pop_fire |-> turn_expected_busy && (int'(sched_pop_member) == turn_expected));

  a_turn_head :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_clear)
      sched_pop_fire |-> sched_pop_tag == sched_head_q[sched_pop_member]);

endmodule

bind okn_data_mover okn_data_mover_chk #(
    .NUM_CMD_TAGS      (NUM_CMD_TAGS),
    .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS),
    .NUM_GROUPS        (NUM_GROUPS)
) u_data_mover_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctrl_all_clear        (ctrl_all_clear),
    .dm_prp_req_valid      (dm_prp_req_valid),
    .prp_dm_req_ready      (prp_dm_req_ready),
    .dm_prp_req            (dm_prp_req),
    .dm_rd_req_valid       (dm_rd_req_valid),
    .rd_dm_req_ready       (rd_dm_req_ready),
    .dm_rd_req             (dm_rd_req),
    .dm_rd_rsp_ready       (dm_rd_rsp_ready),
    .dm_wr_req_valid       (dm_wr_req_valid),
    .wr_dm_req_ready       (wr_dm_req_ready),
    .dm_wr_req             (dm_wr_req),
    .dm_wr_beat_valid      (dm_wr_beat_valid),
    .wr_dm_beat_ready      (wr_dm_beat_ready),
    .dm_wr_beat            (dm_wr_beat),
    .dm_buf_req_valid      (dm_buf_req_valid),
    .buf_dm_req_ready      (buf_dm_req_ready),
    .dm_buf_req            (dm_buf_req),
    .dm_buf_alloc_valid    (dm_buf_alloc_valid),
    .dm_buf_alloc_cont     (dm_buf_alloc_cont),
    .buf_dm_alloc_ready    (buf_dm_alloc_ready),
    .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid),
    .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready),
    .nvme_ftl_wr_post      (nvme_ftl_wr_post),
    .done_load             (done_load),
    .done_load_tag         (done_load_tag),
    .done_valid_q          (done_valid_q),
    .done_tag_q            (done_q.tag),
    .parse_all_xfer_valid  (parse_all_xfer_valid),
    .parse_xfer_tag        (parse_all_xfer.tag),
    .parse_dm_write_valid  (parse_dm_write_valid),
    .parse_dm_write        (parse_dm_write),
    .dispatch_valid_q      (dispatch_valid_q),
    .dispatch_tag_q        (dispatch_q.tag),
    .dispatch_dir_q        (dispatch_q.xfer.dir),
    .host_ctx_rd_en        (u_to_host.ctx_rd_en),
    .host_ctx_rd_tag       (u_to_host.ctx_rd_tag),
    .turn_task_q           (u_to_dev.turn_task_q),
    .turn_ctx_task         (u_to_dev.ctx_rdata.fw_task),
    .tag_active_q          (tag_active_q),
    .rtag_free_q           (u_to_dev.rtag_free_q),
    .rtag_release          (u_to_dev.rtag_release),
    .rtag_release_tag      (u_to_dev.rtag_release_tag),
    .rec_busy_q            (u_to_dev.u_post.rec_busy_q),
    .rec_pending_q         (u_to_dev.u_post.rec_pending_q),
    .land_valid            (u_to_dev.land_valid),
    .land_slot_first       (u_to_dev.land_slot_first),
    .meta_push             (u_to_host.window_req),
    .meta_push_ready       (u_to_host.meta_push_ready),
    .data_push             (buf_dm_rdata_valid),
    .data_push_ready       (u_to_host.data_push_ready),
    .return_push_ready     (u_to_host.return_push_ready),
    .land_push             (u_to_dev.u_land.entry_push),
    .land_push_ready       (u_to_dev.u_land.land_push_ready),
    .prp_rsp_valid         (prp_dm_rsp_valid),
    .prp_side_valid        (prp_side_valid),
    .ftl_nvme_rd_post_valid(ftl_nvme_rd_post_valid),
    .nvme_ftl_rd_post_ready(nvme_ftl_rd_post_ready),
    .rd_post_tag           (ftl_nvme_rd_post.tag),
    .tag_cancel_q          (tag_cancel_q),
    .cancel_accept         (cancel_accept),
    .cpl_dm_cancel_valid   (cpl_dm_cancel_valid),
    .cpl_dm_cancel         (cpl_dm_cancel),
    .ftl_nvme_cpl_valid    (ftl_nvme_cpl_valid),
    .nvme_ftl_cpl_ready    (nvme_ftl_cpl_ready),
    .ftl_nvme_cpl_tag      (ftl_nvme_cpl_tag),
    .sched_busy_q          (u_to_dev.u_sched.busy_q),
    .sched_pop_fire        (u_to_dev.u_sched.pop_fire),
    .sched_pop_member      (u_to_dev.u_sched.pick_q),
    .sched_pop_tag         (u_to_dev.u_sched.pop_tag),
    .sched_head_q          (u_to_dev.u_sched.head_q)
);
