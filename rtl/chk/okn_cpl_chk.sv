// Assertions for the completion unit.
// Checkers take whole port structs and test some fields, and disable on the async reset.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module okn_cpl_chk
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 129,
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned OUT_DEPTH    = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctrl_all_clear,
    input logic                             ftl_nvme_cpl_valid,
    input logic                             nvme_ftl_cpl_ready,
    input ftl_cpl_t                         ftl_nvme_cpl,
    input logic                             parse_cpl_ctx_valid,
    input cpl_dispatch_t                    parse_cpl_ctx,
    input logic                             dm_cpl_done_valid,
    input tag_status_t                      dm_cpl_done,
    input logic                             wr_cpl_data_rsp_valid,
    input wr_rsp_t                          wr_cpl_data_rsp,
    input logic                             mbx_cpl_fw_valid,
    input logic                             cpl_mbx_fw_ready,
    input logic                             cpl_mbx_fw_result_valid,
    input logic                             cpl_wr_req_valid,
    input logic                             wr_cpl_req_ready,
    input wr_req_t                          cpl_wr_req,
    input logic                             cpl_wr_beat_valid,
    input logic                             wr_cpl_beat_ready,
    input wr_beat_t                         cpl_wr_beat,
    input logic                             cpl_mbx_event_valid,
    input logic                             mbx_cpl_event_ready,
    input fw_event_t                        cpl_mbx_event,
    input logic          [NUM_CMD_TAGS-1:0] ftl_done_q,
    input logic          [NUM_CMD_TAGS-1:0] built_q,
    input logic          [NUM_CMD_TAGS-1:0] data_done_q,
    input logic          [NUM_CMD_TAGS-1:0] late_q,
    input logic                             ftl_valid_s1,
    input cmd_tag_t                         ftl_tag_s1,
    input logic                             ftl_data_done_s1,
    input logic                             dm_valid_s1,
    input cmd_tag_t                         dm_tag_s1,
    input logic                             dm_ftl_done_s1,
    input logic                             bdata_valid_s1,
    input cmd_tag_t                         bdata_tag_s1,
    input logic                             bdata_built_s1,
    input logic                             bdata_reported_s1,
    input logic                             entry_valid,
    input logic                             entry_fw,
    input cmd_tag_t                         entry_tag,
    input logic                             entry_valid_s2,
    input logic                             entry_fw_s2,
    input cmd_tag_t                         entry_tag_s2,
    input logic                             join_push,
    input logic                             join_push_ready,
    input logic                             late_valid_s2,
    input logic                             late_push_ready,
    input logic          [             3:0] occupancy_q,
    input logic                             build_push,
    input logic                             build_push_ready,
    input logic                             alloc_valid,
    input logic                             alloc_firmware,
    input qid_t                             alloc_cqid,
    input logic                             alloc_full,
    input logic                             alloc_enabled,
    input logic                             cq_create,
    input qid_t                             create_qid,
    input qptr_t                            create_size,
    input logic                             alloc_take,
    input qptr_t                            alloc_tail,
    input logic                             alloc_phase,
    input qptr_t                            alloc_size,
    input qptr_t                            alloc_next_tail,
    input logic                             alloc_wrap,
    input logic                             cqe_aw_fire,
    input qid_t                             cqe_aw_cq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_all_clear);

  // HANDSHAKES DRIVEN HERE
  a_aw_hold :
  assert property (cpl_wr_req_valid && !wr_cpl_req_ready |=> cpl_wr_req_valid && $stable(
      cpl_wr_req
  ));
  a_beat_hold :
  assert property (cpl_wr_beat_valid && !wr_cpl_beat_ready |=> cpl_wr_beat_valid && $stable(
      cpl_wr_beat
  ));
  a_event_hold :
  assert property (cpl_mbx_event_valid && !mbx_cpl_event_ready |=> cpl_mbx_event_valid && $stable(
      cpl_mbx_event
  ));

  // JOIN
  a_ftl_once :
  assert property (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready |-> !ftl_done_q[ftl_nvme_cpl.tag]);
  // The built bit is written a cycle after entry, so the entry stage behind counts as built.
  logic [NUM_CMD_TAGS-1:0] built_seen;
  always_comb begin
    built_seen = built_q;
    if (entry_valid_s2 && !entry_fw_s2) built_seen[entry_tag_s2] = 1'b1;
  end

  a_build_once :
  assert property (entry_valid && !entry_fw |-> !built_seen[entry_tag]);

  // The read-ahead merges only the join's own writes, so no event may meet its tag's dispatch.
  a_dispatch_apart_ftl :
  assert property (parse_cpl_ctx_valid && ftl_nvme_cpl_valid |-> parse_cpl_ctx.tag != ftl_nvme_cpl.tag);
  a_dispatch_apart_dm :
  assert property (parse_cpl_ctx_valid && dm_cpl_done_valid |-> parse_cpl_ctx.tag != dm_cpl_done.tag);
  a_dispatch_apart_bdata :
  assert property (parse_cpl_ctx_valid && wr_cpl_data_rsp_valid && !wr_cpl_data_rsp.discard
      |-> parse_cpl_ctx.tag != wr_cpl_data_rsp.tag);

  // Bits read ahead agree with the flops in the join stage.
  a_ahead_data_done :
  assert property (ftl_valid_s1 |-> ftl_data_done_s1 == data_done_q[ftl_tag_s1]);
  a_ahead_ftl_done :
  assert property (dm_valid_s1 |-> dm_ftl_done_s1 == ftl_done_q[dm_tag_s1]);
  a_ahead_built :
  assert property (bdata_valid_s1 |-> bdata_built_s1 == built_seen[bdata_tag_s1]);
  a_ahead_reported :
  assert property (bdata_valid_s1 |-> bdata_reported_s1 == late_q[bdata_tag_s1]);

  // QUEUES THAT MUST NOT FILL
  a_join_fifo_room :
  assert property (join_push |-> join_push_ready);
  a_late_fifo_room :
  assert property (late_valid_s2 |-> late_push_ready);
  a_output_room :
  assert property (build_push |-> build_push_ready);
  a_occupancy_bound :
  assert property (occupancy_q <= 4'(OUT_DEPTH));

  // Admission reserved room for every completion except firmware ones on the admin queue.
  a_io_cq_not_full :
  assert property (alloc_valid && !(alloc_firmware && alloc_cqid == '0) |-> !alloc_full);
  a_cq_enabled :
  assert property (alloc_valid && !alloc_firmware |-> alloc_enabled);

  // SLOT STATE AGAINST A FLOP MODEL
  // The model keeps size, tail and phase of every CQ as the slot stage must see them.
  qptr_t model_tail [NUM_QUEUES];
  logic  model_phase[NUM_QUEUES];
  qptr_t model_size [NUM_QUEUES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        model_tail[q]  <= '0;
        model_phase[q] <= 1'b1;
        model_size[q]  <= '0;
      end
    end else if (ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        model_tail[q]  <= '0;
        model_phase[q] <= 1'b1;
      end
    end else begin
      if (alloc_take) begin
        model_tail[alloc_cqid]  <= alloc_next_tail;
        model_phase[alloc_cqid] <= alloc_phase ^ alloc_wrap;
      end
      if (cq_create) begin
        model_tail[create_qid]  <= '0;
        model_phase[create_qid] <= 1'b1;
        model_size[create_qid]  <= create_size;
      end
    end
  end

  a_slot_tail :
  assert property (alloc_valid |-> alloc_tail == model_tail[alloc_cqid]
      && alloc_phase == model_phase[alloc_cqid]);
  a_slot_size :
  assert property (alloc_valid && alloc_enabled |-> alloc_size == model_size[alloc_cqid]);

  // A CREATE resets the committed tail, so no CQE of the CQ may sit between its slot and its AW.
  int slots_owed[NUM_QUEUES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) slots_owed[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        slots_owed[q] <= slots_owed[q] + int'(alloc_take && (alloc_cqid == qid_t'(q)))
            - int'(cqe_aw_fire && (cqe_aw_cq == qid_t'(q)));
      end
    end
  end

  a_create_on_idle_cq :
  assert property (cq_create |-> slots_owed[create_qid] == 0
      && !(alloc_take && alloc_cqid == create_qid));

  // FIRMWARE RESULTS
  int fw_pending;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_clear) begin
      fw_pending <= 0;
    end else begin
      fw_pending <= fw_pending + int'(mbx_cpl_fw_valid && cpl_mbx_fw_ready)
          - int'(cpl_mbx_fw_result_valid);
    end
  end
  a_fw_result_owed :
  assert property (cpl_mbx_fw_result_valid |-> fw_pending > 0);

endmodule

bind okn_cpl okn_cpl_chk #(
    .NUM_QUEUES  (NUM_QUEUES),
    .NUM_CMD_TAGS(NUM_CMD_TAGS),
    .OUT_DEPTH   (OUT_DEPTH)
) u_okn_cpl_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_all_clear         (ctrl_all_clear),
    .ftl_nvme_cpl_valid     (ftl_nvme_cpl_valid),
    .nvme_ftl_cpl_ready     (nvme_ftl_cpl_ready),
    .ftl_nvme_cpl           (ftl_nvme_cpl),
    .parse_cpl_ctx_valid    (parse_cpl_ctx_valid),
    .parse_cpl_ctx          (parse_cpl_ctx),
    .dm_cpl_done_valid      (dm_cpl_done_valid),
    .dm_cpl_done            (dm_cpl_done),
    .wr_cpl_data_rsp_valid  (wr_cpl_data_rsp_valid),
    .wr_cpl_data_rsp        (wr_cpl_data_rsp),
    .mbx_cpl_fw_valid       (mbx_cpl_fw_valid),
    .cpl_mbx_fw_ready       (cpl_mbx_fw_ready),
    .cpl_mbx_fw_result_valid(cpl_mbx_fw_result_valid),
    .cpl_wr_req_valid       (cpl_wr_req_valid),
    .wr_cpl_req_ready       (wr_cpl_req_ready),
    .cpl_wr_req             (cpl_wr_req),
    .cpl_wr_beat_valid      (cpl_wr_beat_valid),
    .wr_cpl_beat_ready      (wr_cpl_beat_ready),
    .cpl_wr_beat            (cpl_wr_beat),
    .cpl_mbx_event_valid    (cpl_mbx_event_valid),
    .mbx_cpl_event_ready    (mbx_cpl_event_ready),
    .cpl_mbx_event          (cpl_mbx_event),
    .ftl_done_q             (ftl_done_q),
    .built_q                (built_q),
    .data_done_q            (data_done_q),
    .late_q                 (late_q),
    .ftl_valid_s1           (ftl_valid_s1),
    .ftl_tag_s1             (ftl_s1.tag),
    .ftl_data_done_s1       (ftl_data_done_s1),
    .dm_valid_s1            (dm_valid_s1),
    .dm_tag_s1              (dm_s1.tag),
    .dm_ftl_done_s1         (dm_ftl_done_s1),
    .bdata_valid_s1         (bdata_valid_s1),
    .bdata_tag_s1           (bdata_tag_s1),
    .bdata_built_s1         (bdata_built_s1),
    .bdata_reported_s1      (bdata_reported_s1),
    .entry_valid            (entry_valid),
    .entry_fw               (entry_fw),
    .entry_tag              (entry_tag),
    .entry_valid_s2         (entry_valid_s2),
    .entry_fw_s2            (entry_fw_s2),
    .entry_tag_s2           (entry_tag_s2),
    .join_push              (join_push),
    .join_push_ready        (join_push_ready),
    .late_valid_s2          (late_valid_s2),
    .late_push_ready        (late_push_ready),
    .occupancy_q            (occupancy_q),
    .build_push             (u_cq.build_valid_s5),
    .build_push_ready       (u_cq.out_push_ready),
    .alloc_valid            (u_cq.join_cq_valid),
    .alloc_firmware         (u_cq.join_cq_firmware),
    .alloc_cqid             (u_cq.join_cq_cqid),
    .alloc_full             (u_cq.alloc_full),
    .alloc_enabled          (u_cq.enabled_q[u_cq.join_cq_cqid]),
    .cq_create              (u_cq.cq_create),
    .create_qid             (u_cq.ctrl_all_qcfg.qid),
    .create_size            (u_cq.ctrl_all_qcfg.size),
    .alloc_take             (u_cq.alloc_take),
    .alloc_tail             (u_cq.alloc_tail),
    .alloc_phase            (u_cq.alloc_phase),
    .alloc_size             (u_cq.alloc_size),
    .alloc_next_tail        (u_cq.alloc_next_tail),
    .alloc_wrap             (u_cq.alloc_wrap),
    .cqe_aw_fire            (u_cq.aw_fire),
    .cqe_aw_cq              (u_cq.out_head.cq)
);
