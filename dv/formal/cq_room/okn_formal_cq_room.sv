// Queue arbiter alone, with fetch, completion and host reduced to counters at its ports.
// Design outputs that no property reads stay open.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n also gates the environment's valids, so nothing is offered while the design is in reset.
/* verilator lint_off SYNCASYNCNET */
module okn_formal_cq_room
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES   = 3,
    parameter int unsigned NUM_CMD_TAGS = 8,
    parameter int unsigned NUM_GROUPS   = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic       [2:0] choose_size,
    input logic             choose_shared_cq,
    input sq_prio_e         choose_prio,
    input logic             choose_wrr,
    input logic       [2:0] choose_burst,
    input logic             choose_db,
    input logic       [1:0] choose_db_qid,
    input logic             choose_db_is_cq,
    input logic       [3:0] choose_db_value,
    input logic             choose_fetch,
    input logic             choose_fetch_sq,
    input admit_cnt_t       choose_fetch_count,
    input logic             choose_post,
    input logic             choose_post_sq,
    input logic             choose_release,
    input logic             choose_release_sq,
    input logic       [1:0] choose_open,
    input logic       [1:0] choose_allow,
    input logic             choose_event_ready,
    input logic             choose_clear
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned CONFIG_STEPS = 4;

  typedef logic [COUNT_W-1:0] count_t;

  // DESIGN SIGNALS
  logic                           ctrl_all_run;
  logic                           ctrl_all_clear;
  logic                           ctrl_all_qcfg_valid;
  queue_cfg_t                     ctrl_all_qcfg;
  arb_cfg_t                       mbx_arb_cfg;
  logic                           bar_arb_db_valid;
  logic                           arb_bar_db_ready;
  logic                           db_ready_q;  // ready of the cycle before
  doorbell_t                      bar_arb_db;
  logic                           arb_mbx_event_valid;
  logic                           mbx_arb_event_ready;
  fw_event_t                      arb_mbx_event;
  qptr_t         [NUM_QUEUES-1:0] cpl_arb_cq_tail;
  qptr_t         [NUM_QUEUES-1:0] arb_cpl_cq_head;
  logic                           arb_fetch_admit_valid;
  admit_t                         arb_fetch_admit;
  logic                           fetch_arb_fetched_valid;
  fetched_t                       fetch_arb_fetched;
  logic                           cpl_all_release_valid;
  tag_release_t                   cpl_all_release;
  logic                           parse_arb_charge_valid;
  charge_t                        parse_arb_charge;
  logic                           arb_reg_admit_valid;
  group_admit_t                   arb_reg_admit;
  logic                           arb_reg_charge_valid;
  group_charge_t                  arb_reg_charge;
  logic          [NUM_GROUPS-1:0] reg_arb_open;
  admit_cnt_t    [NUM_GROUPS-1:0] reg_arb_allow;
  qid_t                           mbx_arb_stat_qid;
  logic          [   CMD_TAG_W:0] arb_mbx_stat_inflight;
  logic          [   CMD_TAG_W:0] arb_ctrl_inflight;

  // ENVIRONMENT STATE
  // Index 1 and 2 are the two I/O SQs and their CQs, index 0 is never created.
  logic          [           2:0] config_step_q;
  logic                           configured;
  logic                           wrr_q;
  logic          [           2:0] burst_q;
  qptr_t         [NUM_QUEUES-1:0] cq_size_q;
  qid_t          [NUM_QUEUES-1:0] sq_cq_q;
  qptr_t         [NUM_QUEUES-1:0] head_q;
  qptr_t         [NUM_QUEUES-1:0] tail_q;
  count_t        [NUM_QUEUES-1:0] owed_q;  // admitted on the CQ's SQs, no CQE yet
  count_t        [NUM_QUEUES-1:0] unfetched_q;
  count_t        [NUM_QUEUES-1:0] running_q;  // fetched, no CQE yet
  count_t        [NUM_QUEUES-1:0] unreleased_q;  // CQE written, tag not released

  // HANDSHAKES
  logic                           clear;
  qid_t                           admit_sq;
  qid_t                           admit_cq;
  logic                           fetch;
  qid_t                           fetch_sq;
  admit_cnt_t                     fetch_count;
  logic                           post;
  qid_t                           post_sq;
  qid_t                           post_cq;
  logic                           release_cmd;
  qid_t                           release_sq;
  logic                           db_enabled;
  logic                           db_fits;
  logic                           db_in_posted;
  logic                           head_write;
  qptr_t                          db_value;
  qid_t                           db_qid;

  // PROPERTY TERMS
  qptr_t         [NUM_QUEUES-1:0] used;
  logic          [NUM_QUEUES-1:0] room_ok;
  logic                           admit_ok;
  logic                           post_ok;

  // QUEUE CONFIGURATION
  // CQ 1, SQ 1 on CQ 1, CQ 2, then SQ 2 on CQ 1 or CQ 2, every queue of 2, 4, 6 or 8 entries.
  // Admission runs from the start, so SQ 1 is served while the rest is created.
  assign configured = (config_step_q == 3'(CONFIG_STEPS));
  assign clear = rst_n && configured && choose_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_step_q <= '0;
      wrr_q         <= 1'b0;
      burst_q       <= '0;
      cq_size_q     <= '0;
      sq_cq_q       <= '0;
    end else if (clear) begin
      config_step_q <= '0;
    end else if (!configured) begin
      config_step_q <= config_step_q + 1'b1;
      case (config_step_q)
        3'd0: begin
          cq_size_q[1] <= qptr_t'(choose_size) | qptr_t'(1);
          wrr_q        <= choose_wrr;
          burst_q      <= choose_burst;
        end
        3'd1: sq_cq_q[1] <= qid_t'(1);
        3'd2: cq_size_q[2] <= qptr_t'(choose_size) | qptr_t'(1);
        3'd3: sq_cq_q[2] <= choose_shared_cq ? qid_t'(1) : qid_t'(2);
        default: ;
      endcase
    end
  end

  always_comb begin
    ctrl_all_qcfg_valid = rst_n && !configured;
    ctrl_all_qcfg = '0;
    ctrl_all_qcfg.op = QOP_CREATE;
    ctrl_all_qcfg.is_cq = !config_step_q[0];
    ctrl_all_qcfg.qid = qid_t'(config_step_q[1]) + 1'b1;
    ctrl_all_qcfg.base_page = page_num_t'(config_step_q) + 1'b1;
    ctrl_all_qcfg.size = qptr_t'(choose_size) | qptr_t'(1);
    ctrl_all_qcfg.prio = choose_prio;
    ctrl_all_qcfg.cqid = (config_step_q == 3'd3 && !choose_shared_cq) ? qid_t'(2) : qid_t'(1);
    ctrl_all_qcfg.group = group_t'(config_step_q[1]);
  end

  assign ctrl_all_run = 1'b1;
  assign ctrl_all_clear = clear;
  assign mbx_arb_cfg = '{hpw: 8'd3, mpw: 8'd1, lpw: 8'd0, burst: burst_q};

  // REGULATOR VERDICTS AND CHARGES
  assign reg_arb_open = choose_open;
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++)
    reg_arb_allow[g] = choose_allow[g] ? admit_cnt_t'(MAX_FETCH_ENTRIES) : admit_cnt_t'(1);
  end

  // DOORBELLS
  // A CQ head doorbell is written only when its value lies between the head and the tail.
  assign db_qid = qid_t'(choose_db_qid);
  assign db_value = qptr_t'(choose_db_value);
  assign db_enabled = (db_qid == qid_t'(1) && config_step_q != '0)
      || (db_qid == qid_t'(2) && config_step_q > 3'd2);
  assign db_fits = choose_db_is_cq ? (db_value <= cq_size_q[db_qid[1:0]]) : 1'b1;

  always_comb begin
    if (head_q[db_qid[1:0]] <= tail_q[db_qid[1:0]]) begin
      db_in_posted = (db_value >= head_q[db_qid[1:0]]) && (db_value <= tail_q[db_qid[1:0]]);
    end else begin
      db_in_posted = (db_value >= head_q[db_qid[1:0]]) || (db_value <= tail_q[db_qid[1:0]]);
    end
  end

  // The BAR0 slave takes a doorbell W only while the ready flop is high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_ready_q <= 1'b0;
    end else begin
      db_ready_q <= arb_bar_db_ready;
    end
  end

  assign bar_arb_db_valid = rst_n && !clear && choose_db && db_ready_q;
  assign bar_arb_db = '{
          is_cq: choose_db_is_cq,
          qid: db_qid,
          value: DB_VALUE_W'(choose_db_value)
      };
  assign head_write = bar_arb_db_valid && choose_db_is_cq && db_enabled && db_fits && db_in_posted;

  assign mbx_arb_event_ready = choose_event_ready;
  assign parse_arb_charge_valid = 1'b0;
  assign parse_arb_charge = '0;
  assign mbx_arb_stat_qid = qid_t'(1);

  // FETCH
  assign fetch_sq = choose_fetch_sq ? qid_t'(2) : qid_t'(1);
  assign fetch_count = choose_fetch_count;
  assign fetch = rst_n && !clear && choose_fetch && fetch_count != '0
      && count_t'(fetch_count) <= unfetched_q[fetch_sq[1:0]];
  assign fetch_arb_fetched_valid = fetch;
  assign fetch_arb_fetched = '{qid: fetch_sq, count: fetch_count};

  // CQE WRITES
  assign post_sq = choose_post_sq ? qid_t'(2) : qid_t'(1);
  assign post_cq = sq_cq_q[post_sq[1:0]];
  assign post = rst_n && !clear && choose_post && running_q[post_sq[1:0]] != '0;

  always_comb begin
    cpl_arb_cq_tail = '0;
    for (int q = 1; q < NUM_QUEUES; q++) cpl_arb_cq_tail[q] = tail_q[q];
  end

  // RELEASE
  assign release_sq = choose_release_sq ? qid_t'(2) : qid_t'(1);
  assign release_cmd = rst_n && !clear && choose_release && unreleased_q[release_sq[1:0]] != '0;
  assign cpl_all_release_valid = release_cmd;
  assign cpl_all_release = '{tag: '0, sqid: release_sq};

  // ADMISSIONS
  assign admit_sq = arb_fetch_admit.qid;
  assign admit_cq = sq_cq_q[admit_sq[1:0]];

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      owed_q       <= '0;
      unfetched_q  <= '0;
      running_q    <= '0;
      unreleased_q <= '0;
    end else if (clear) begin
      head_q       <= '0;
      tail_q       <= '0;
      owed_q       <= '0;
      unfetched_q  <= '0;
      running_q    <= '0;
      unreleased_q <= '0;
    end else begin
      for (int q = 1; q < NUM_QUEUES; q++) begin
        automatic count_t owed_next = owed_q[q];
        automatic count_t unfetched_next = unfetched_q[q];
        automatic count_t running_next = running_q[q];
        automatic count_t unreleased_next = unreleased_q[q];

        if (head_write && db_qid == qid_t'(q)) head_q[q] <= db_value;

        if (arb_fetch_admit_valid && admit_sq == qid_t'(q)) begin
          unfetched_next = unfetched_next + count_t'(arb_fetch_admit.count);
        end
        if (arb_fetch_admit_valid && admit_cq == qid_t'(q)) begin
          owed_next = owed_next + count_t'(arb_fetch_admit.count);
        end
        if (fetch && fetch_sq == qid_t'(q)) begin
          unfetched_next = unfetched_next - count_t'(fetch_count);
          running_next   = running_next + count_t'(fetch_count);
        end
        if (post && post_sq == qid_t'(q)) begin
          running_next    = running_next - 1'b1;
          unreleased_next = unreleased_next + 1'b1;
        end
        if (post && post_cq == qid_t'(q)) begin
          owed_next = owed_next - 1'b1;
          tail_q[q] <= (tail_q[q] == cq_size_q[q]) ? '0 : tail_q[q] + 1'b1;
        end
        if (release_cmd && release_sq == qid_t'(q)) unreleased_next = unreleased_next - 1'b1;

        owed_q[q]       <= owed_next;
        unfetched_q[q]  <= unfetched_next;
        running_q[q]    <= running_next;
        unreleased_q[q] <= unreleased_next;
      end
    end
  end

  // DESIGN
  okn_queue_arb #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CMD_TAGS(NUM_CMD_TAGS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_run           (ctrl_all_run),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_arb_wrr           (wrr_q),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .mbx_arb_cfg            (mbx_arb_cfg),
      .bar_arb_db_valid       (bar_arb_db_valid),
      .arb_bar_db_ready       (arb_bar_db_ready),
      .bar_arb_db             (bar_arb_db),
      .arb_mbx_event_valid    (arb_mbx_event_valid),
      .mbx_arb_event_ready    (mbx_arb_event_ready),
      .arb_mbx_event          (arb_mbx_event),
      .cpl_arb_cq_tail        (cpl_arb_cq_tail),
      .arb_cpl_cq_head        (arb_cpl_cq_head),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .parse_arb_charge_valid (parse_arb_charge_valid),
      .parse_arb_charge       (parse_arb_charge),
      .arb_reg_admit_valid    (arb_reg_admit_valid),
      .arb_reg_admit          (arb_reg_admit),
      .arb_reg_charge_valid   (arb_reg_charge_valid),
      .arb_reg_charge         (arb_reg_charge),
      .reg_arb_open           (reg_arb_open),
      .reg_arb_allow          (reg_arb_allow),
      .mbx_arb_stat_qid       (mbx_arb_stat_qid),
      .arb_mbx_stat_inflight  (arb_mbx_stat_inflight),
      .arb_ctrl_inflight      (arb_ctrl_inflight)
  );

  // PROPERTY TERMS
  // Entries in use count from the head the host last announced, so a lagging head in the design
  // only makes it more careful.
  always_comb begin
    used    = '0;
    room_ok = '1;
    for (int q = 1; q < NUM_QUEUES; q++) begin
      used[q] = (tail_q[q] >= head_q[q]) ? tail_q[q] - head_q[q]
          : tail_q[q] + cq_size_q[q] + 1'b1 - head_q[q];
      room_ok[q] = (COUNT_W'(used[q]) + owed_q[q]) <= COUNT_W'(cq_size_q[q]);
    end
  end

  assign admit_ok = !arb_fetch_admit_valid
      || (((admit_sq == qid_t'(1) && config_step_q > 3'd1) || (admit_sq == qid_t'(2) && configured))
          && arb_fetch_admit.count != '0 && !arb_fetch_admit.admin);

  assign post_ok = !post || (tail_q[post_cq[1:0]] == cq_size_q[post_cq[1:0]]
      ? head_q[post_cq[1:0]] != '0 : head_q[post_cq[1:0]] != tail_q[post_cq[1:0]] + 1'b1);

  // CQ 1 full, then room returned by a head doorbell
  logic full_seen_q;
  logic room_returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_seen_q     <= 1'b0;
      room_returned_q <= 1'b0;
    end else if (clear) begin
      full_seen_q     <= 1'b0;
      room_returned_q <= 1'b0;
    end else begin
      if (owed_q[1] != '0 && (COUNT_W'(used[1]) + owed_q[1]) == COUNT_W'(cq_size_q[1])) begin
        full_seen_q <= 1'b1;
      end
      if (full_seen_q && head_write && db_qid == qid_t'(1) && db_value != head_q[1]) begin
        room_returned_q <= 1'b1;
      end
    end
  end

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
      cr_room : assert (&room_ok);
      cr_admit : assert (admit_ok);
      cr_post : assert (post_ok);
      cr_full_shared :
      cover (configured && sq_cq_q[2] == qid_t'(1) && owed_q[1] != '0
          && (COUNT_W'(used[1]) + owed_q[1]) == COUNT_W'(cq_size_q[1]));
      cr_clear_owed : cover (clear && owed_q[1] != '0 && owed_q[2] != '0);
      cr_room_returned : cover (arb_fetch_admit_valid && admit_cq == qid_t'(1) && room_returned_q);
    end
  end
`endif

`ifdef VERILATOR
  // SVA TWINS
  int unsigned sva_errors = 0;

  cr_room_sva :
  assert property (@(posedge clk) disable iff (!rst_n) &room_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  cr_admit_sva :
  assert property (@(posedge clk) disable iff (!rst_n) arb_fetch_admit_valid |-> admit_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end

  cr_post_sva :
  assert property (@(posedge clk) disable iff (!rst_n) post |-> post_ok)
  else begin
    sva_errors++;
    $display("%m failed at %0t", $time);
  end
`endif

endmodule
