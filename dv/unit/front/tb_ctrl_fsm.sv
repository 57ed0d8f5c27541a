// Unit testbench of the controller enable, reset and shutdown sequences.
module tb_ctrl_fsm;
  import okn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SETTLE_CYCLES = 6;
  localparam int CLEAR_CYCLE = 2;  // after the last drain condition

  // CC, CSTS and event fields as the register tables give them
  localparam logic [31:0] CC_EN = 32'h0000_0001;
  localparam logic [31:0] CC_GOOD_RR = 32'h0046_0001;
  localparam logic [31:0] CC_GOOD_WRR = 32'h0046_0801;
  localparam logic [31:0] CC_SHN_NORMAL = 32'h0000_4000;
  localparam logic [31:0] CC_SHN_ABRUPT = 32'h0000_8000;
  localparam logic [31:0] CC_SHN_RESERVED = 32'h0000_C000;

  logic                     clk;
  logic                     rst_n;
  longint                   cycle;
  int                       errors;

  logic       [       31:0] bar_ctrl_cc;
  logic                     bar_ctrl_cc_write;
  logic       [       31:0] bar_ctrl_aqa;
  logic       [       63:0] bar_ctrl_asq;
  logic       [       63:0] bar_ctrl_acq;
  logic       [       31:0] ctrl_bar_csts;
  logic                     mbx_ctrl_qcfg_valid;
  logic                     ctrl_mbx_qcfg_ready;
  queue_cfg_t               mbx_ctrl_qcfg;
  logic                     ctrl_all_qcfg_valid;
  queue_cfg_t               ctrl_all_qcfg;
  logic                     ctrl_all_run;
  logic                     ctrl_all_quiesce;
  logic                     ctrl_all_clear;
  logic                     ctrl_arb_wrr;
  logic                     fetch_ctrl_fatal;
  logic                     cpl_ctrl_fatal;
  logic                     intr_ctrl_fatal;
  logic                     rd_ctrl_idle;
  logic                     wr_ctrl_idle;
  logic       [CMD_TAG_W:0] arb_ctrl_inflight;
  logic                     arb_ctrl_stat_busy;
  logic                     ctrl_mbx_qcfg_refused;
  logic       [CMD_TAG_W:0] mbx_ctrl_fw_held;
  logic                     nvme_ftl_abort_req;
  logic                     ftl_nvme_abort_ack;
  logic                     mbx_ctrl_reset_ack;
  logic                     mbx_ctrl_shutdown_ack;
  logic                     ctrl_mbx_event_valid;
  logic                     mbx_ctrl_event_ready;
  fw_event_t                ctrl_mbx_event;

  okn_ctrl_fsm u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bar_ctrl_cc          (bar_ctrl_cc),
      .bar_ctrl_cc_write    (bar_ctrl_cc_write),
      .bar_ctrl_aqa         (bar_ctrl_aqa),
      .bar_ctrl_asq         (bar_ctrl_asq),
      .bar_ctrl_acq         (bar_ctrl_acq),
      .ctrl_bar_csts        (ctrl_bar_csts),
      .mbx_ctrl_qcfg_valid  (mbx_ctrl_qcfg_valid),
      .ctrl_mbx_qcfg_ready  (ctrl_mbx_qcfg_ready),
      .mbx_ctrl_qcfg        (mbx_ctrl_qcfg),
      .ctrl_all_qcfg_valid  (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg        (ctrl_all_qcfg),
      .ctrl_all_run         (ctrl_all_run),
      .ctrl_all_quiesce     (ctrl_all_quiesce),
      .ctrl_all_clear       (ctrl_all_clear),
      .ctrl_arb_wrr         (ctrl_arb_wrr),
      .fetch_ctrl_fatal     (fetch_ctrl_fatal),
      .cpl_ctrl_fatal       (cpl_ctrl_fatal),
      .intr_ctrl_fatal      (intr_ctrl_fatal),
      .rd_ctrl_idle         (rd_ctrl_idle),
      .wr_ctrl_idle         (wr_ctrl_idle),
      .arb_ctrl_inflight    (arb_ctrl_inflight),
      .arb_ctrl_stat_busy   (arb_ctrl_stat_busy),
      .ctrl_mbx_qcfg_refused(ctrl_mbx_qcfg_refused),
      .mbx_ctrl_fw_held     (mbx_ctrl_fw_held),
      .nvme_ftl_abort_req   (nvme_ftl_abort_req),
      .ftl_nvme_abort_ack   (ftl_nvme_abort_ack),
      .mbx_ctrl_reset_ack   (mbx_ctrl_reset_ack),
      .mbx_ctrl_shutdown_ack(mbx_ctrl_shutdown_ack),
      .ctrl_mbx_event_valid (ctrl_mbx_event_valid),
      .mbx_ctrl_event_ready (mbx_ctrl_event_ready),
      .ctrl_mbx_event       (ctrl_mbx_event)
  );

  // CLOCK, CYCLE COUNT, WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAIL ctrl_fsm: watchdog after %0d cycles", cycle);
        $finish;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // MONITORS
  // Outputs are sampled one time unit after the falling edge, when every input of the cycle is set.
  typedef struct {
    longint     cycle;
    queue_cfg_t cfg;
  } qcfg_seen_t;

  typedef struct {
    longint    cycle;
    fw_event_t event_value;
    logic      in_reset;     // taken while quiesce or clear was high
  } event_seen_t;

  qcfg_seen_t  qcfg_seen            [$];
  int unsigned refused_count;
  event_seen_t event_seen           [$];
  longint      clear_seen           [$];
  queue_cfg_t  mbx_taken            [$];
  int unsigned event_ready_percent;
  logic        drain_inputs_ok_last;
  longint      reset_ack_cycle;
  longint      drain_start_cycle;

  always @(negedge clk) begin
    mbx_ctrl_event_ready = ($urandom_range(0, 99) < event_ready_percent);
    #1;
    if (rst_n) begin
      if (ctrl_all_qcfg_valid) qcfg_seen.push_back('{cycle, ctrl_all_qcfg});
      if (ctrl_mbx_event_valid && mbx_ctrl_event_ready) begin
        event_seen.push_back('{cycle, ctrl_mbx_event, ctrl_all_quiesce || ctrl_all_clear});
      end
      if (mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready) mbx_taken.push_back(mbx_ctrl_qcfg);

      // a clear must follow a cycle in which every drain condition held
      if (ctrl_all_clear) begin
        clear_seen.push_back(cycle);
        if (!drain_inputs_ok_last) fail("clear without idle ports and the FTL acknowledge");
        if ((reset_ack_cycle < drain_start_cycle) || (reset_ack_cycle > cycle - 2)) begin
          fail($sformatf(
               "clear in cycle %0d, firmware acknowledge in cycle %0d", cycle, reset_ack_cycle));
        end
      end
      drain_inputs_ok_last = rd_ctrl_idle && wr_ctrl_idle && ftl_nvme_abort_ack;
      if (mbx_ctrl_reset_ack) reset_ack_cycle = cycle;
    end
  end

  // DRIVER TASKS
  task automatic write_cc(input logic [31:0] value);
    @(negedge clk);
    bar_ctrl_cc       = value;
    bar_ctrl_cc_write = 1'b1;
    @(negedge clk);
    bar_ctrl_cc_write = 1'b0;
  endtask

  task automatic pulse(ref logic signal_to_pulse);
    @(negedge clk);
    signal_to_pulse = 1'b1;
    @(negedge clk);
    signal_to_pulse = 1'b0;
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic logic csts_rdy();
    return ctrl_bar_csts[0];
  endfunction

  function automatic logic csts_cfs();
    return ctrl_bar_csts[1];
  endfunction

  function automatic logic [1:0] csts_shst();
    return ctrl_bar_csts[3:2];
  endfunction

  // Waits for the next event of this kind, up to a limit, and checks its data
  task automatic expect_event(input event_kind_e kind, input logic [23:0] data,
                              input int unsigned start, input string what);
    bit found;
    found = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 200 && !found; wait_cycles++) begin
      for (int i = start; i < event_seen.size(); i++) begin
        if (event_seen[i].event_value.kind == kind && event_seen[i].event_value.data == data) begin
          found = 1'b1;
        end
      end
      if (!found) @(negedge clk);
    end
    if (!found) fail($sformatf("%s: no event kind %0d data %h", what, kind, data));
  endtask

  task automatic expect_no_event(input int unsigned start, input string what);
    if (event_seen.size() != start) begin
      fail($sformatf("%s: unexpected event %p", what, event_seen[start].event_value));
    end
  endtask

  function automatic queue_cfg_t admin_cq_expected();
    queue_cfg_t cfg;
    cfg           = '0;
    cfg.op        = QOP_CREATE;
    cfg.is_cq     = 1'b1;
    cfg.qid       = '0;
    cfg.base_page = bar_ctrl_acq[63:12];
    cfg.size      = bar_ctrl_aqa[27:16];
    cfg.vector    = '0;
    cfg.ien       = 1'b1;
    return cfg;
  endfunction

  function automatic queue_cfg_t admin_sq_expected();
    queue_cfg_t cfg;
    cfg           = '0;
    cfg.op        = QOP_CREATE;
    cfg.is_cq     = 1'b0;
    cfg.qid       = '0;
    cfg.base_page = bar_ctrl_asq[63:12];
    cfg.size      = bar_ctrl_aqa[11:0];
    cfg.prio      = PRIO_URGENT;
    cfg.cqid      = '0;
    cfg.group     = '0;
    return cfg;
  endfunction

  function automatic logic cc_supported(input logic [31:0] cc);
    return (cc[6:4] == 3'd0) && (cc[10:7] == 4'd0) && (cc[13:11] <= 3'd1) && (cc[19:16] == 4'd6)
        && (cc[23:20] == 4'd4);
  endfunction

  // ENABLE
  task automatic enable_and_check(input logic [31:0] cc, input string what);
    int unsigned qcfg_start;
    int unsigned event_start;
    qcfg_start  = qcfg_seen.size();
    event_start = event_seen.size();
    write_cc(cc);
    idle_cycles(SETTLE_CYCLES);
    if (cc_supported(cc)) begin
      if (!csts_rdy() || csts_cfs() || !ctrl_all_run) begin
        fail($sformatf("%s: CSTS %h run %0d after a good enable", what, ctrl_bar_csts, ctrl_all_run
             ));
      end
      if (ctrl_arb_wrr != (cc[13:11] == 3'd1)) fail($sformatf("%s: ctrl_arb_wrr wrong", what));
      if (qcfg_seen.size() != qcfg_start + 2) begin
        fail($sformatf("%s: %0d broadcasts at enable", what, qcfg_seen.size() - qcfg_start));
      end else begin
        if (qcfg_seen[qcfg_start].cfg != admin_cq_expected()) begin
          fail($sformatf("%s: admin CQ broadcast %p", what, qcfg_seen[qcfg_start].cfg));
        end
        if (qcfg_seen[qcfg_start+1].cfg != admin_sq_expected()) begin
          fail($sformatf("%s: admin SQ broadcast %p", what, qcfg_seen[qcfg_start+1].cfg));
        end
        if (qcfg_seen[qcfg_start+1].cycle != qcfg_seen[qcfg_start].cycle + 1) begin
          fail($sformatf("%s: admin broadcasts not back to back", what));
        end
      end
      expect_event(EVT_ENABLED, 24'd0, event_start, what);
    end else begin
      if (csts_rdy() || !csts_cfs() || ctrl_all_run) begin
        fail($sformatf("%s: CSTS %h run %0d after a bad enable", what, ctrl_bar_csts, ctrl_all_run
             ));
      end
      if (qcfg_seen.size() != qcfg_start) fail($sformatf("%s: broadcast after a bad enable", what));
      expect_event(EVT_FATAL, 24'(FATAL_BAD_CONFIG), event_start, what);
    end
  endtask

  // CONTROLLER RESET
  // The four drain conditions are released in the order given, with random gaps and glitches.
  task automatic drain_and_check(input int unsigned order[4], input logic reenable,
                                 input string what);
    int unsigned event_start;
    int unsigned clear_start;
    int unsigned qcfg_start;
    logic [31:0] cc_now;
    logic rd_released;
    logic was_ready;
    logic was_failed;
    event_start = event_seen.size();
    clear_start = clear_seen.size();
    qcfg_start = qcfg_seen.size();
    rd_ctrl_idle = 1'b0;
    wr_ctrl_idle = 1'b0;
    cc_now = bar_ctrl_cc;
    was_ready = csts_rdy();
    was_failed = csts_cfs();
    write_cc(cc_now & ~CC_EN);
    drain_start_cycle = cycle;
    idle_cycles(3);
    if (!ctrl_all_quiesce || !nvme_ftl_abort_req || ctrl_all_run) begin
      fail($sformatf(
           "%s: quiesce %0d abort %0d run %0d after CC.EN cleared",
           what,
           ctrl_all_quiesce,
           nvme_ftl_abort_req,
           ctrl_all_run
           ));
    end
    expect_event(EVT_CTRL_RESET, 24'd0, event_start, what);
    if (reenable) write_cc(cc_now);

    rd_released = 1'b0;
    for (int step = 0; step < 4; step++) begin
      idle_cycles($urandom_range(1, 12));
      if (clear_seen.size() != clear_start)
        fail($sformatf("%s: clear before step %0d", what, step));
      if (!ctrl_all_quiesce) fail($sformatf("%s: quiesce dropped before step %0d", what, step));
      if (csts_rdy() != was_ready || (was_failed && !csts_cfs())) begin
        fail($sformatf("%s: CSTS %h changed before the drain ended", what, ctrl_bar_csts));
      end
      case (order[step])
        0: begin
          rd_ctrl_idle = 1'b1;
          rd_released  = 1'b1;
        end
        1: wr_ctrl_idle = 1'b1;
        2: ftl_nvme_abort_ack = 1'b1;
        default: pulse(mbx_ctrl_reset_ack);
      endcase
      // idle ports may still bounce while other conditions are pending
      if (step < 3 && $urandom_range(0, 2) == 0) begin
        @(negedge clk);
        rd_ctrl_idle = 1'b0;
        @(negedge clk);
        rd_ctrl_idle = rd_released;
      end
    end

    idle_cycles(SETTLE_CYCLES);
    if (clear_seen.size() != clear_start + 1) begin
      fail($sformatf("%s: %0d clear pulses after the drain", what, clear_seen.size() - clear_start
           ));
    end
    if (ctrl_all_quiesce || nvme_ftl_abort_req)
      fail($sformatf("%s: drain outputs still high", what));
    if (csts_cfs()) fail($sformatf("%s: CFS not cleared", what));

    // The FTL drops its acknowledge once the request falls.
    ftl_nvme_abort_ack = 1'b0;
    if (reenable) begin
      idle_cycles(SETTLE_CYCLES);
      if (!csts_rdy() || !ctrl_all_run) fail($sformatf("%s: not ready after the drain", what));
      if (qcfg_seen.size() != qcfg_start + 2) begin
        fail($sformatf("%s: %0d broadcasts after the drain", what, qcfg_seen.size() - qcfg_start));
      end else if ((qcfg_seen[qcfg_start].cfg != admin_cq_expected())
                   || (qcfg_seen[qcfg_start+1].cfg != admin_sq_expected())
                   || (qcfg_seen[qcfg_start].cycle <= clear_seen[$])) begin
        fail($sformatf("%s: admin load after the drain wrong", what));
      end
      expect_event(EVT_ENABLED, 24'd0, event_start, what);
    end else begin
      if (csts_rdy() || ctrl_all_run) fail($sformatf("%s: ready after the drain", what));
      if (qcfg_seen.size() != qcfg_start) fail($sformatf("%s: broadcast during the drain", what));
    end
    rd_ctrl_idle = 1'b1;
    wr_ctrl_idle = 1'b1;
  endtask

  // SHUTDOWN
  task automatic shutdown_and_check(input logic [31:0] shn, input int unsigned order[3],
                                    input string what);
    int unsigned event_start;
    event_start = event_seen.size();
    wr_ctrl_idle = 1'b0;
    arb_ctrl_inflight = 11'd5;
    mbx_ctrl_fw_held = 11'd2;
    write_cc(bar_ctrl_cc | shn);
    idle_cycles(2);
    if (csts_shst() != 2'b01 || ctrl_all_run) begin
      fail($sformatf("%s: SHST %0d run %0d after CC.SHN", what, csts_shst(), ctrl_all_run));
    end
    expect_event(EVT_SHUTDOWN, 24'(shn == CC_SHN_ABRUPT), event_start, what);
    for (int step = 0; step < 3; step++) begin
      idle_cycles($urandom_range(1, 10));
      if (csts_shst() != 2'b01)
        fail($sformatf("%s: SHST %0d before step %0d", what, csts_shst(), step));
      case (order[step])
        0: wr_ctrl_idle = 1'b1;
        1: begin
          arb_ctrl_inflight = 11'd3;
          mbx_ctrl_fw_held  = 11'd3;
        end
        default: pulse(mbx_ctrl_shutdown_ack);
      endcase
    end
    idle_cycles(SETTLE_CYCLES);
    if (csts_shst() != 2'b10)
      fail($sformatf("%s: SHST %0d after every condition", what, csts_shst()));
    if (ctrl_all_run) fail($sformatf("%s: run high after shutdown", what));
  endtask

  // FIRMWARE QUEUE COMMANDS
  // Q_QID is written before Q_CMD, so the qid is presented a cycle or more ahead of valid.
  task automatic send_mbx_qcfg(input queue_cfg_t cfg, output logic busy_at_take);
    @(negedge clk);
    mbx_ctrl_qcfg = cfg;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    mbx_ctrl_qcfg_valid = 1'b1;
    #1;
    while (!ctrl_mbx_qcfg_ready) begin
      @(negedge clk);
      #1;
    end
    busy_at_take = arb_ctrl_stat_busy;
    @(negedge clk);
    mbx_ctrl_qcfg_valid = 1'b0;
    mbx_ctrl_qcfg = queue_cfg_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  function automatic queue_cfg_t random_cfg();
    queue_cfg_t cfg;
    cfg = queue_cfg_t'({$urandom, $urandom, $urandom, $urandom});
    cfg.qid = 8'($urandom_range(1, 128));
    return cfg;
  endfunction

  task automatic check_mbx_forwarding(input int unsigned count, input logic expect_broadcast,
                                      input string what);
    int unsigned qcfg_start;
    queue_cfg_t sent[$];
    qcfg_start = qcfg_seen.size();
    for (int i = 0; i < count; i++) begin
      queue_cfg_t cfg;
      logic       busy;
      logic       refuse;
      cfg = random_cfg();
      // every other command is an SQ CREATE, on a few qids so that some are running
      if (i % 2 == 0) begin
        cfg.op = QOP_CREATE;
        cfg.is_cq = 1'b0;
        cfg.qid = 8'($urandom_range(1, 4));
      end
      busy_in_flight = ($urandom_range(0, 3) == 0);
      send_mbx_qcfg(cfg, busy);
      busy_in_flight = 1'b0;
      refuse = expect_broadcast && (cfg.op == QOP_CREATE) && !cfg.is_cq && busy;
      if (!refuse) sent.push_back(cfg);
      else refused_count++;
      #1;
      if (ctrl_mbx_qcfg_refused !== refuse) begin
        fail($sformatf(
             "%s: refused %0d for %p with busy %0d", what, ctrl_mbx_qcfg_refused, cfg, busy));
      end
    end
    idle_cycles(3);
    if (!expect_broadcast) begin
      if (qcfg_seen.size() != qcfg_start) fail($sformatf("%s: broadcast while not ready", what));
    end else if (qcfg_seen.size() != qcfg_start + sent.size()) begin
      fail($sformatf(
           "%s: %0d broadcasts for %0d commands", what, qcfg_seen.size() - qcfg_start, sent.size()
           ));
    end else begin
      for (int i = 0; i < sent.size(); i++) begin
        if (qcfg_seen[qcfg_start+i].cfg != sent[i]) begin
          fail($sformatf(
               "%s: broadcast %0d is %p, sent %p", what, i, qcfg_seen[qcfg_start+i].cfg, sent[i]));
        end
      end
    end
  endtask

  // A command presented right after the enabling CC write waits for the admin
  // pair. A CREATE of the admin SQ must then find it busy and be refused.
  task automatic check_mbx_during_load(input string what, input logic admin_create);
    int unsigned qcfg_start;
    queue_cfg_t  cfg;
    qcfg_start = qcfg_seen.size();
    cfg = random_cfg();
    if (admin_create) begin
      cfg.op = QOP_CREATE;
      cfg.is_cq = 1'b0;
      cfg.qid = '0;
    end else if (cfg.op == QOP_CREATE) begin
      cfg.is_cq = 1'b1;
    end
    fork
      write_cc(CC_GOOD_RR);
      begin
        @(negedge clk);
        @(negedge clk);
        mbx_ctrl_qcfg_valid = 1'b1;
        mbx_ctrl_qcfg = cfg;
        #1;
        while (!ctrl_mbx_qcfg_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        mbx_ctrl_qcfg_valid = 1'b0;
      end
    join
    #1;
    if (ctrl_mbx_qcfg_refused !== admin_create)
      fail($sformatf("%s: refused %0d", what, ctrl_mbx_qcfg_refused));
    idle_cycles(SETTLE_CYCLES);
    if (admin_create) begin
      if (qcfg_seen.size() != qcfg_start + 2) begin
        fail($sformatf("%s: %0d broadcasts", what, qcfg_seen.size() - qcfg_start));
      end
    end else if (qcfg_seen.size() != qcfg_start + 3) begin
      fail($sformatf("%s: %0d broadcasts", what, qcfg_seen.size() - qcfg_start));
    end else if ((qcfg_seen[qcfg_start].cfg != admin_cq_expected())
                 || (qcfg_seen[qcfg_start+1].cfg != admin_sq_expected())
                 || (qcfg_seen[qcfg_start+2].cfg != cfg)) begin
      fail($sformatf("%s: firmware command not held behind the admin pair", what));
    end
  endtask

  // FATAL INPUTS
  task automatic fatal_and_check(input int unsigned cause_mask, input string what);
    int unsigned event_start;
    event_start = event_seen.size();
    @(negedge clk);
    fetch_ctrl_fatal = cause_mask[0];
    cpl_ctrl_fatal   = cause_mask[1];
    intr_ctrl_fatal  = cause_mask[2];
    @(negedge clk);
    fetch_ctrl_fatal = 1'b0;
    cpl_ctrl_fatal   = 1'b0;
    intr_ctrl_fatal  = 1'b0;
    idle_cycles(2);
    if (!csts_cfs() || ctrl_all_run)
      fail($sformatf("%s: CFS %0d run %0d", what, csts_cfs(), ctrl_all_run));
    if (cause_mask[0]) expect_event(EVT_FATAL, 24'(FATAL_FETCH_READ), event_start, what);
    if (cause_mask[1]) expect_event(EVT_FATAL, 24'(FATAL_CQE_WRITE), event_start, what);
    if (cause_mask[2]) expect_event(EVT_FATAL, 24'(FATAL_MSIX_WRITE), event_start, what);
  endtask

  // CC WRITES WITH EN CLEAR
  // While disabled, a CC write that leaves EN at 0 starts nothing, whatever its other fields.
  // SHN is kept at 00b because a shutdown request is taken in any state.
  task automatic cc_en_clear_and_check(input string what);
    int unsigned        qcfg_start;
    int unsigned        event_start;
    int unsigned        clear_start;
    logic               wrr_before;
    logic        [31:0] values      [$];
    while (ctrl_mbx_event_valid) @(negedge clk);
    qcfg_start = qcfg_seen.size();
    event_start = event_seen.size();
    clear_start = clear_seen.size();
    wrr_before = ctrl_arb_wrr;
    values = '{
        32'h0000_0000,
        CC_GOOD_RR & ~CC_EN,
        CC_GOOD_WRR & ~CC_EN,
        32'h0046_1800,
        $urandom & ~(CC_EN | CC_SHN_NORMAL | CC_SHN_ABRUPT)
    };
    foreach (values[i]) begin
      write_cc(values[i]);
      idle_cycles(SETTLE_CYCLES);
      if (ctrl_bar_csts != '0 || ctrl_all_run || ctrl_all_quiesce || nvme_ftl_abort_req
          || ctrl_arb_wrr != wrr_before) begin
        fail($sformatf(
             "%s: CC %h with EN clear gave CSTS %h run %0d quiesce %0d abort %0d wrr %0d",
             what,
             values[i],
             ctrl_bar_csts,
             ctrl_all_run,
             ctrl_all_quiesce,
             nvme_ftl_abort_req,
             ctrl_arb_wrr
             ));
      end
      if (qcfg_seen.size() != qcfg_start || clear_seen.size() != clear_start) begin
        fail($sformatf("%s: CC %h with EN clear gave a broadcast or clear", what, values[i]));
      end
      expect_no_event(event_start, $sformatf("%s: CC %h with EN clear", what, values[i]));
    end
  endtask

  // STATUS AND EVENT COUNTS
  task automatic expect_status(input logic [1:0] shst, input logic cfs, input logic rdy,
                               input logic run, input string what);
    if (ctrl_bar_csts != {28'd0, shst, cfs, rdy} || ctrl_all_run != run) begin
      fail($sformatf(
           "%s: CSTS %h run %0d, expected SHST %0d CFS %0d RDY %0d run %0d",
           what,
           ctrl_bar_csts,
           ctrl_all_run,
           shst,
           cfs,
           rdy,
           run
           ));
    end
  endtask

  // Counts shutdown events from start and fails any taken in a drain or clear cycle
  task automatic check_shutdown_events(input int unsigned start, input int unsigned expected,
                                       input string what);
    int unsigned count;
    count = 0;
    for (int i = start; i < event_seen.size(); i++) begin
      if (event_seen[i].event_value.kind == EVT_SHUTDOWN) begin
        count++;
        if (event_seen[i].in_reset) begin
          fail($sformatf(
               "%s: shutdown event taken in cycle %0d, during the drain or clear",
               what,
               event_seen[i].cycle
               ));
        end
      end
    end
    if (count != expected) begin
      fail($sformatf("%s: %0d shutdown events, expected %0d", what, count, expected));
    end
  endtask

  // SHUTDOWN WHILE DISABLED
  // Only an enable ends it, and a second CC.SHN write meanwhile is dropped.
  task automatic disabled_shutdown_and_check(input string what);
    int unsigned event_start;
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_start = event_seen.size();
    write_cc(CC_SHN_NORMAL);
    idle_cycles(2);
    expect_status(2'b01, 1'b0, 1'b0, 1'b0, $sformatf("%s, SHN 01b", what));
    expect_event(EVT_SHUTDOWN, 24'd0, event_start, what);
    pulse(mbx_ctrl_shutdown_ack);
    idle_cycles(SETTLE_CYCLES);
    expect_status(2'b10, 1'b0, 1'b0, 1'b0, $sformatf("%s, acknowledged", what));

    event_start = event_seen.size();
    write_cc(CC_SHN_ABRUPT);
    idle_cycles(20);
    expect_status(2'b10, 1'b0, 1'b0, 1'b0, $sformatf("%s, SHN 10b after 01b", what));
    expect_no_event(event_start, $sformatf("%s, SHN 10b after 01b", what));

    enable_and_check(CC_GOOD_RR, $sformatf("%s, enable", what));
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, enable", what));
  endtask

  // FATAL WHILE DISABLED
  // CFS outlives the enable, so the admin pair loads and RDY sets while run stays low.
  task automatic fatal_before_enable_and_check(input string what);
    int unsigned qcfg_start;
    int unsigned event_start;
    int unsigned order[4];
    fatal_and_check(4, what);
    write_cc(CC_GOOD_RR & ~CC_EN);
    idle_cycles(SETTLE_CYCLES);
    expect_status(2'b00, 1'b1, 1'b0, 1'b0, $sformatf("%s, CC with EN clear", what));

    qcfg_start  = qcfg_seen.size();
    event_start = event_seen.size();
    write_cc(CC_GOOD_RR);
    idle_cycles(SETTLE_CYCLES);
    expect_status(2'b00, 1'b1, 1'b1, 1'b0, $sformatf("%s, enable", what));
    if (qcfg_seen.size() != qcfg_start + 2) begin
      fail($sformatf("%s: %0d broadcasts at enable", what, qcfg_seen.size() - qcfg_start));
    end
    expect_event(EVT_ENABLED, 24'd0, event_start, what);
    idle_cycles(20);
    expect_status(2'b00, 1'b1, 1'b1, 1'b0, $sformatf("%s, enabled", what));

    random_order4(order);
    drain_and_check(order, 1'b1, $sformatf("%s, drain", what));
  endtask

  // CC.SHN AROUND THE CLEAR
  // The firmware acknowledge is the last drain condition and goes in cycle 0, which puts the
  // clear in CLEAR_CYCLE (C). The unit sees a CC write one cycle after it takes effect at the
  // BAR0 slave, so a write taking effect in C + offset is driven in C + offset + 1.
  task automatic shutdown_at_clear_and_check(input int offset, input logic in_force,
                                             input logic [31:0] shn, input string what);
    logic              starts;
    logic              ready_before;
    logic        [1:0] csts_at_clear;
    logic              clear_at_clear;
    logic        [1:0] shst_after_clear;
    int unsigned       event_start;

    if (in_force) begin
      shutdown_and_check(CC_SHN_NORMAL, '{0, 1, 2}, what);
      arb_ctrl_inflight = '0;
      mbx_ctrl_fw_held  = '0;
    end

    // A shutdown in force ends at the clear and a write before C changes nothing. Without one,
    // a write up to C - 1 starts a shutdown that outlives the clear, and one from C on starts it
    // as while disabled.
    starts = !in_force || (offset >= 0);

    // drain held on the firmware acknowledge alone
    write_cc(bar_ctrl_cc & ~(CC_EN | CC_SHN_RESERVED));
    drain_start_cycle = cycle;
    idle_cycles(2);
    ftl_nvme_abort_ack = 1'b1;
    idle_cycles(4);
    event_start = event_seen.size();

    for (int k = 0; k <= CLEAR_CYCLE + 1; k++) begin
      @(negedge clk);
      mbx_ctrl_reset_ack = (k == 0);
      bar_ctrl_cc_write  = (k == CLEAR_CYCLE + offset + 1);
      if (bar_ctrl_cc_write) bar_ctrl_cc = shn;
      #1;
      if (k == CLEAR_CYCLE - 1) ready_before = csts_rdy();
      if (k == CLEAR_CYCLE) begin
        csts_at_clear  = ctrl_bar_csts[1:0];
        clear_at_clear = ctrl_all_clear;
      end
      if (k == CLEAR_CYCLE + 1) shst_after_clear = csts_shst();
    end
    @(negedge clk);
    bar_ctrl_cc_write  = 1'b0;
    ftl_nvme_abort_ack = 1'b0;
    if (!ready_before || csts_at_clear != 2'b00 || !clear_at_clear) begin
      fail($sformatf("%s: clear not in cycle %0d", what, CLEAR_CYCLE));
    end
    if (in_force && shst_after_clear != 2'b00) begin
      fail($sformatf(
           "%s: SHST %0d in C + 1, shutdown in force not ended by the clear", what, shst_after_clear
           ));
    end
    if (!in_force && offset == -2 && shst_after_clear != 2'b01) begin
      fail($sformatf(
           "%s: SHST %0d in C + 1, shutdown started in the reset ended by the clear",
           what,
           shst_after_clear
           ));
    end
    idle_cycles(SETTLE_CYCLES);
    expect_status(starts ? 2'b01 : 2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, after the clear", what));

    if (starts) begin
      expect_event(EVT_SHUTDOWN, 24'(shn == CC_SHN_ABRUPT), event_start, what);
      idle_cycles(20);
      check_shutdown_events(event_start, 1, what);
    end else begin
      idle_cycles(20);
      check_shutdown_events(event_start, 0, what);
    end

    pulse(mbx_ctrl_shutdown_ack);
    idle_cycles(SETTLE_CYCLES);
    expect_status(starts ? 2'b10 : 2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, acknowledged", what));
    enable_and_check(CC_GOOD_RR, $sformatf("%s, enable", what));
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, enable", what));
  endtask

  // Returns the cycle of the next clear and leaves the caller in the cycle after it
  task automatic wait_clear(output longint clear_cycle, input string what);
    int wait_cycles;
    wait_cycles = 0;
    #1;
    while (!ctrl_all_clear && wait_cycles < 50) begin
      @(negedge clk);
      #1;
      wait_cycles++;
    end
    if (!ctrl_all_clear) fail($sformatf("%s: no clear", what));
    clear_cycle = cycle;
    @(negedge clk);
    #1;
  endtask

  // SHUTDOWN STARTED IN A CONTROLLER RESET
  // The mailbox takes every event, so an early shutdown event shows up in the drain. With
  // reenable, CC.EN is written again during the drain and the controller must become ready with
  // the shutdown in force, and a second reset without CC.SHN ends it.
  task automatic shutdown_in_reset_and_check(input logic [31:0] shn, input logic with_reset_write,
                                             input logic ack_before_reset_ack, input logic reenable,
                                             input string what);
    int unsigned event_start;
    int unsigned qcfg_start;
    int unsigned ready_percent_before;
    longint      clear_cycle;
    logic        abrupt;
    logic        enabled_seen;

    abrupt = (shn == CC_SHN_ABRUPT);
    ready_percent_before = event_ready_percent;
    event_ready_percent = 100;
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_start = event_seen.size();
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, before", what));

    // reset with the drain held on every condition
    rd_ctrl_idle = 1'b0;
    wr_ctrl_idle = 1'b0;
    arb_ctrl_inflight = 11'd5;
    mbx_ctrl_fw_held = 11'd2;
    if (with_reset_write) begin
      write_cc((CC_GOOD_RR & ~CC_EN) | shn);
      drain_start_cycle = cycle;
    end else begin
      write_cc(CC_GOOD_RR & ~CC_EN);
      drain_start_cycle = cycle;
      idle_cycles($urandom_range(1, 6));
      write_cc((CC_GOOD_RR & ~CC_EN) | shn);
    end
    idle_cycles(2);
    expect_status(2'b01, 1'b0, 1'b1, 1'b0, $sformatf("%s, SHN in the reset", what));
    if (!ctrl_all_quiesce) fail($sformatf("%s: quiesce low after CC.EN cleared", what));
    expect_event(EVT_CTRL_RESET, 24'd0, event_start, what);
    if (reenable) write_cc(CC_GOOD_RR);
    qcfg_start = qcfg_seen.size();

    // shutdown acknowledge ahead of the reset acknowledge, with SHST 10b still in the drain
    if (ack_before_reset_ack) begin
      idle_cycles($urandom_range(1, 6));
      pulse(mbx_ctrl_shutdown_ack);
      idle_cycles(SETTLE_CYCLES);
      expect_status(2'b01, 1'b0, 1'b1, 1'b0, $sformatf("%s, acknowledged with writes open", what));
      wr_ctrl_idle = 1'b1;
      arb_ctrl_inflight = 11'd2;
      idle_cycles(SETTLE_CYCLES);
      expect_status(2'b10, 1'b0, 1'b1, 1'b0, $sformatf("%s, acknowledged in the drain", what));
    end

    // end of the drain
    idle_cycles($urandom_range(1, 6));
    rd_ctrl_idle = 1'b1;
    wr_ctrl_idle = 1'b1;
    arb_ctrl_inflight = '0;
    mbx_ctrl_fw_held = '0;
    ftl_nvme_abort_ack = 1'b1;
    idle_cycles($urandom_range(1, 6));
    if (!ctrl_all_quiesce) fail($sformatf("%s: drain ended early", what));
    pulse(mbx_ctrl_reset_ack);
    wait_clear(clear_cycle, what);
    ftl_nvme_abort_ack = 1'b0;
    expect_status(ack_before_reset_ack ? 2'b10 : 2'b01, 1'b0, 1'b0, 1'b0, $sformatf(
                  "%s, C + 1", what));

    // shutdown acknowledge after the clear
    if (reenable) begin
      idle_cycles(SETTLE_CYCLES);
      expect_status(2'b01, 1'b0, 1'b1, 1'b0, $sformatf("%s, ready in shutdown", what));
      if (qcfg_seen.size() != qcfg_start + 2 || qcfg_seen[qcfg_start].cycle <= clear_cycle
          || qcfg_seen[qcfg_start].cfg != admin_cq_expected()
          || qcfg_seen[qcfg_start+1].cfg != admin_sq_expected()) begin
        fail($sformatf("%s: admin load after the clear wrong", what));
      end
      expect_event(EVT_ENABLED, 24'd0, event_start, what);
    end
    if (!ack_before_reset_ack) begin
      idle_cycles($urandom_range(1, 6));
      expect_status(2'b01, 1'b0, reenable, 1'b0, $sformatf("%s, after the clear", what));
      pulse(mbx_ctrl_shutdown_ack);
      idle_cycles(SETTLE_CYCLES);
    end
    expect_status(2'b10, 1'b0, reenable, 1'b0, $sformatf("%s, acknowledged", what));

    // exactly one event, after the clear and ahead of the enabled event
    expect_event(EVT_SHUTDOWN, 24'(abrupt), event_start, what);
    idle_cycles(20);
    check_shutdown_events(event_start, 1, what);
    enabled_seen = 1'b0;
    for (int i = event_start; i < event_seen.size(); i++) begin
      if (event_seen[i].event_value.kind == EVT_ENABLED) enabled_seen = 1'b1;
      if (event_seen[i].event_value.kind == EVT_SHUTDOWN) begin
        if (event_seen[i].cycle <= clear_cycle) begin
          fail($sformatf(
               "%s: shutdown event in cycle %0d, clear in %0d",
               what,
               event_seen[i].cycle,
               clear_cycle
               ));
        end
        if (enabled_seen) fail($sformatf("%s: enabled event ahead of the shutdown event", what));
      end
    end

    // A second reset ends the shutdown at its clear, because the mark of the first has gone.
    if (reenable) begin
      event_start = event_seen.size();
      write_cc(CC_GOOD_RR & ~CC_EN);
      drain_start_cycle = cycle;
      idle_cycles(2);
      expect_status(2'b10, 1'b0, 1'b1, 1'b0, $sformatf("%s, second reset", what));
      ftl_nvme_abort_ack = 1'b1;
      pulse(mbx_ctrl_reset_ack);
      wait_clear(clear_cycle, $sformatf("%s, second reset", what));
      ftl_nvme_abort_ack = 1'b0;
      expect_status(2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, second reset C + 1", what));
      pulse(mbx_ctrl_shutdown_ack);
      idle_cycles(20);
      expect_status(2'b00, 1'b0, 1'b0, 1'b0, $sformatf(
                    "%s, acknowledged after the second clear", what));
      check_shutdown_events(event_start, 0, $sformatf("%s, second reset", what));
    end

    // enable from disabled
    enable_and_check(CC_GOOD_RR, $sformatf("%s, enable", what));
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, enable", what));
    event_ready_percent = ready_percent_before;
  endtask

  // SHUTDOWN IN FORCE AT A CONTROLLER RESET
  // The write clearing CC.EN keeps CC.SHN at 01b and an abrupt one follows in the drain. Neither
  // starts a shutdown, and the one in force ends at the clear without its acknowledge.
  task automatic shutdown_in_force_reset_and_check(input string what);
    int unsigned event_start;
    int unsigned ready_percent_before;
    longint      clear_cycle;

    ready_percent_before = event_ready_percent;
    event_ready_percent  = 100;
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_start = event_seen.size();
    write_cc(CC_GOOD_RR | CC_SHN_NORMAL);
    idle_cycles(2);
    expect_status(2'b01, 1'b0, 1'b1, 1'b0, $sformatf("%s, SHN while ready", what));
    expect_event(EVT_SHUTDOWN, 24'd0, event_start, what);
    idle_cycles(2);

    event_start = event_seen.size();
    rd_ctrl_idle = 1'b0;
    wr_ctrl_idle = 1'b0;
    arb_ctrl_inflight = 11'd4;
    mbx_ctrl_fw_held = 11'd1;
    write_cc((CC_GOOD_RR & ~CC_EN) | CC_SHN_NORMAL);
    drain_start_cycle = cycle;
    idle_cycles($urandom_range(1, 6));
    write_cc((CC_GOOD_RR & ~CC_EN) | CC_SHN_ABRUPT);
    idle_cycles(2);
    expect_status(2'b01, 1'b0, 1'b1, 1'b0, $sformatf("%s, in the drain", what));
    expect_event(EVT_CTRL_RESET, 24'd0, event_start, what);

    rd_ctrl_idle = 1'b1;
    wr_ctrl_idle = 1'b1;
    arb_ctrl_inflight = '0;
    mbx_ctrl_fw_held = '0;
    ftl_nvme_abort_ack = 1'b1;
    idle_cycles($urandom_range(1, 6));
    pulse(mbx_ctrl_reset_ack);
    wait_clear(clear_cycle, what);
    ftl_nvme_abort_ack = 1'b0;
    expect_status(2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, C + 1", what));

    // late acknowledge ignored
    pulse(mbx_ctrl_shutdown_ack);
    idle_cycles(20);
    expect_status(2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, acknowledged after the clear", what));
    check_shutdown_events(event_start, 0, what);

    enable_and_check(CC_GOOD_RR, $sformatf("%s, enable", what));
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, enable", what));
    event_ready_percent = ready_percent_before;
  endtask

  // SHUTDOWN EVENT PENDING AT A CONTROLLER RESET
  // Four fatal events fill the event FIFO against a stopped mailbox, so the event of a shutdown
  // written while ready is still pending when CC.EN is cleared. That shutdown ends at the clear,
  // and its event is not held, so it leaves in the drain behind the reset event.
  task automatic shutdown_event_pending_at_reset_and_check(input string what);
    int unsigned event_start;
    int unsigned ready_percent_before;
    longint      clear_cycle;
    fw_event_t   shutdown_event;

    shutdown_event = '{kind: EVT_SHUTDOWN, data: 24'd0};
    ready_percent_before = event_ready_percent;
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_ready_percent = 0;
    @(negedge clk);
    event_start = event_seen.size();

    // event FIFO full
    @(negedge clk);
    fetch_ctrl_fatal = 1'b1;
    cpl_ctrl_fatal   = 1'b1;
    intr_ctrl_fatal  = 1'b1;
    @(negedge clk);
    fetch_ctrl_fatal = 1'b0;
    cpl_ctrl_fatal   = 1'b0;
    intr_ctrl_fatal  = 1'b0;
    idle_cycles(4);
    pulse(fetch_ctrl_fatal);
    idle_cycles(3);
    write_cc(CC_GOOD_RR | CC_SHN_NORMAL);
    idle_cycles(2);
    expect_status(2'b01, 1'b1, 1'b1, 1'b0, $sformatf("%s, SHN while ready", what));

    // mailbox opened in the drain
    rd_ctrl_idle = 1'b0;
    write_cc((CC_GOOD_RR & ~CC_EN) | CC_SHN_NORMAL);
    drain_start_cycle = cycle;
    idle_cycles(2);
    event_ready_percent = 100;
    idle_cycles(20);
    if (!ctrl_all_quiesce) fail($sformatf("%s: drain ended early", what));
    if (event_seen.size() != event_start + 6) begin
      fail($sformatf(
           "%s: %0d events in the drain, expected 6", what, event_seen.size() - event_start));
    end else if (event_seen[event_start+4].event_value.kind != EVT_CTRL_RESET
                 || event_seen[event_start+5].event_value != shutdown_event
                 || !event_seen[event_start+5].in_reset) begin
      fail($sformatf(
           "%s: last events %p %p, expected reset and shutdown in the drain",
           what,
           event_seen[event_start+4].event_value,
           event_seen[event_start+5].event_value
           ));
    end

    rd_ctrl_idle = 1'b1;
    ftl_nvme_abort_ack = 1'b1;
    idle_cycles($urandom_range(1, 6));
    pulse(mbx_ctrl_reset_ack);
    wait_clear(clear_cycle, what);
    ftl_nvme_abort_ack = 1'b0;
    expect_status(2'b00, 1'b0, 1'b0, 1'b0, $sformatf("%s, C + 1", what));
    idle_cycles(20);
    if (event_seen.size() != event_start + 6) begin
      fail($sformatf("%s: %0d events in all, expected 6", what, event_seen.size() - event_start));
    end

    enable_and_check(CC_GOOD_RR, $sformatf("%s, enable", what));
    expect_status(2'b00, 1'b0, 1'b1, 1'b1, $sformatf("%s, enable", what));
    event_ready_percent = ready_percent_before;
  endtask

  function automatic void random_order4(output int unsigned order[4]);
    order = '{0, 1, 2, 3};
    for (int i = 3; i > 0; i--) begin
      int unsigned j;
      int unsigned t;
      j = $urandom_range(0, i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
  endfunction

  task automatic check_reset_state(input string what);
    if (ctrl_bar_csts != '0 || ctrl_all_run || ctrl_all_quiesce || ctrl_all_clear || nvme_ftl_abort_req
        || ctrl_all_qcfg_valid || ctrl_mbx_event_valid || ctrl_arb_wrr) begin
      fail($sformatf("%s: outputs not at reset values", what));
    end
  endtask

  // BUSY MODEL
  // The queue arbitration answers for the qid of the mailbox command with the
  // enable and stop bits of the cycle before, and the testbench adds commands
  // in flight on its own.
  logic [255:0] sq_enable_model;
  logic [255:0] sq_stop_model;
  logic         busy_running_q;
  logic         busy_in_flight;

  assign arb_ctrl_stat_busy = busy_running_q || busy_in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_enable_model = '0;
      sq_stop_model   = '0;
      busy_running_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      sq_enable_model = '0;
      sq_stop_model   = '0;
      busy_running_q <= 1'b0;
    end else begin
      busy_running_q <= sq_enable_model[mbx_ctrl_qcfg.qid] && !sq_stop_model[mbx_ctrl_qcfg.qid];
      if (ctrl_all_qcfg_valid && !ctrl_all_qcfg.is_cq) begin
        case (ctrl_all_qcfg.op)
          QOP_CREATE: begin
            sq_enable_model[ctrl_all_qcfg.qid] = 1'b1;
            sq_stop_model[ctrl_all_qcfg.qid]   = 1'b0;
          end
          QOP_DELETE: sq_enable_model[ctrl_all_qcfg.qid] = 1'b0;
          QOP_STOP: sq_stop_model[ctrl_all_qcfg.qid] = 1'b1;
          default: sq_stop_model[ctrl_all_qcfg.qid] = 1'b0;
        endcase
      end
    end
  end

  // MAIN
  initial begin
    int unsigned order4[4];
    int unsigned order3[3];
    int unsigned event_start;
    logic [31:0] bad_cc[$];
    logic [31:0] shn_values[3];

    errors = 0;
    shn_values = '{CC_SHN_NORMAL, CC_SHN_ABRUPT, CC_SHN_RESERVED};

    // A falling edge at time 1 resets every flop before the first clock edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    bar_ctrl_cc = '0;
    bar_ctrl_cc_write = 1'b0;
    bar_ctrl_aqa = 32'h001F_003F;
    bar_ctrl_asq = 64'h0000_0001_2345_6000;
    bar_ctrl_acq = 64'h0000_0002_8765_4000;
    mbx_ctrl_qcfg_valid = 1'b0;
    mbx_ctrl_qcfg = '0;
    busy_in_flight = 1'b0;
    refused_count = 0;
    fetch_ctrl_fatal = 1'b0;
    cpl_ctrl_fatal = 1'b0;
    intr_ctrl_fatal = 1'b0;
    rd_ctrl_idle = 1'b1;
    wr_ctrl_idle = 1'b1;
    arb_ctrl_inflight = '0;
    mbx_ctrl_fw_held = '0;
    ftl_nvme_abort_ack = 1'b0;
    mbx_ctrl_reset_ack = 1'b0;
    mbx_ctrl_shutdown_ack = 1'b0;
    event_ready_percent = 60;
    drain_inputs_ok_last = 1'b0;
    reset_ack_cycle = -1;
    drain_start_cycle = 0;
    repeat (2) @(negedge clk);
    check_reset_state("during rst_n");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_reset_state("after rst_n");

    // CC writes with EN clear right after rst_n
    cc_en_clear_and_check("after rst_n");

    // firmware commands are dropped while disabled
    check_mbx_forwarding(3, 1'b0, "disabled");

    // good enable, round robin, then commands forwarded in order
    enable_and_check(CC_GOOD_RR, "enable rr");
    check_mbx_forwarding(20, 1'b1, "enabled");
    if (refused_count == 0) fail("no SQ CREATE refused");

    // every drain order
    for (int perm = 0; perm < 24; perm++) begin
      int unsigned pool [$];
      int unsigned rest;
      pool = '{0, 1, 2, 3};
      rest = perm;
      for (int i = 0; i < 4; i++) begin
        int unsigned pick;
        pick = rest % (4 - i);
        rest = rest / (4 - i);
        order4[i] = pool[pick];
        pool.delete(pick);
      end
      drain_and_check(order4, perm[0], $sformatf(
                      "drain order %0d%0d%0d%0d", order4[0], order4[1], order4[2], order4[3]));
      if (!perm[0]) enable_and_check(perm[1] ? CC_GOOD_WRR : CC_GOOD_RR, "enable after drain");
    end

    // a firmware reset acknowledge before the drain does not count
    pulse(mbx_ctrl_reset_ack);
    random_order4(order4);
    drain_and_check(order4, 1'b0, "stale firmware acknowledge");

    // CC writes with EN clear once a drain has finished
    cc_en_clear_and_check("after a drain");

    // FTL acknowledge left high from the last drain must fall before it counts
    enable_and_check(CC_GOOD_WRR, "enable wrr");
    begin
      int unsigned clear_start;
      ftl_nvme_abort_ack = 1'b1;
      clear_start = clear_seen.size();
      rd_ctrl_idle = 1'b1;
      wr_ctrl_idle = 1'b1;
      write_cc(bar_ctrl_cc & ~CC_EN);
      pulse(mbx_ctrl_reset_ack);
      idle_cycles(5);
      if (clear_seen.size() != clear_start + 1) fail("quick drain did not clear");
      enable_and_check(CC_GOOD_RR, "enable again");
      clear_start = clear_seen.size();
      drain_start_cycle = cycle;
      write_cc(bar_ctrl_cc & ~CC_EN);
      pulse(mbx_ctrl_reset_ack);
      idle_cycles(10);
      if (clear_seen.size() != clear_start) fail("stale FTL acknowledge ended the drain");
      ftl_nvme_abort_ack = 1'b0;
      idle_cycles(3);
      ftl_nvme_abort_ack = 1'b1;
      idle_cycles(5);
      if (clear_seen.size() != clear_start + 1) fail("drain did not end after a fresh acknowledge");
      ftl_nvme_abort_ack = 1'b0;
    end

    // bad configurations, each followed by a drain
    bad_cc = '{
        32'h0046_0011,
        32'h0046_0081,
        32'h0046_1001,
        32'h0046_1801,
        32'h0046_3801,
        32'h0056_0001,
        32'h0045_0001,
        32'h0036_0001,
        32'h0047_0001
    };
    foreach (bad_cc[i]) begin
      enable_and_check(bad_cc[i], $sformatf("bad cc %h", bad_cc[i]));
      check_mbx_forwarding(2, 1'b0, "failed enable");
      random_order4(order4);
      drain_and_check(order4, 1'b0, "drain after bad cc");
    end

    // fatal inputs one at a time and together
    for (int mask = 1; mask < 8; mask++) begin
      enable_and_check(CC_GOOD_RR, "enable before fatal");
      fatal_and_check(mask, $sformatf("fatal %0d", mask));
      random_order4(order4);
      drain_and_check(order4, 1'b0, "drain after fatal");
    end

    // shutdown, normal, abrupt and reserved, in every order of its conditions
    for (int perm = 0; perm < 18; perm++) begin
      int unsigned pool [$];
      int unsigned rest;
      pool = '{0, 1, 2};
      rest = perm % 6;
      for (int i = 0; i < 3; i++) begin
        int unsigned pick;
        pick = rest % (3 - i);
        rest = rest / (3 - i);
        order3[i] = pool[pick];
        pool.delete(pick);
      end
      enable_and_check(CC_GOOD_RR, "enable before shutdown");
      shutdown_and_check(shn_values[perm/6], order3, $sformatf("shutdown %h", shn_values[perm/6]));
      random_order4(order4);
      arb_ctrl_inflight = '0;
      mbx_ctrl_fw_held  = '0;
      drain_and_check(order4, 1'b0, "drain after shutdown");
      if (csts_shst() != 2'b00) fail("SHST not cleared by the controller reset");
    end

    // firmware command arriving during the admin load
    check_mbx_during_load("command during load", 1'b0);
    random_order4(order4);
    drain_and_check(order4, 1'b0, "drain before the admin CREATE");
    check_mbx_during_load("admin SQ CREATE during load", 1'b1);

    // events under steady backpressure keep their order
    idle_cycles(10);
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_ready_percent = 5;
    event_start = event_seen.size();
    fatal_and_check(1, "fatal under backpressure");
    random_order4(order4);
    drain_and_check(order4, 1'b1, "drain under backpressure");
    event_ready_percent = 60;
    idle_cycles(100);
    if (event_seen.size() < event_start + 3) begin
      fail("events lost under backpressure");
    end else if (event_seen[event_start].event_value.kind != EVT_FATAL
                 || event_seen[event_start+1].event_value.kind != EVT_CTRL_RESET
                 || event_seen[event_start+2].event_value.kind != EVT_ENABLED) begin
      fail("events out of order under backpressure");
    end

    // six events against a stopped mailbox overflow the event FIFO into the pending bits
    idle_cycles(10);
    while (ctrl_mbx_event_valid) @(negedge clk);
    event_ready_percent = 0;
    event_start = event_seen.size();
    @(negedge clk);
    fetch_ctrl_fatal = 1'b1;
    cpl_ctrl_fatal   = 1'b1;
    intr_ctrl_fatal  = 1'b1;
    @(negedge clk);
    fetch_ctrl_fatal = 1'b0;
    cpl_ctrl_fatal   = 1'b0;
    intr_ctrl_fatal  = 1'b0;
    idle_cycles(5);
    write_cc(bar_ctrl_cc | CC_SHN_NORMAL);
    idle_cycles(3);
    drain_start_cycle = cycle;
    write_cc(bar_ctrl_cc & ~(CC_EN | CC_SHN_NORMAL));
    rd_ctrl_idle = 1'b1;
    wr_ctrl_idle = 1'b1;
    ftl_nvme_abort_ack = 1'b1;
    pulse(mbx_ctrl_reset_ack);
    idle_cycles(5);
    ftl_nvme_abort_ack = 1'b0;
    write_cc(CC_GOOD_RR);
    idle_cycles(20);
    if (event_seen.size() != event_start) fail("event taken while the mailbox was stopped");
    event_ready_percent = 60;
    idle_cycles(100);
    begin
      fw_event_t expected[6];
      expected[0] = '{kind: EVT_FATAL, data: 24'(FATAL_FETCH_READ)};
      expected[1] = '{kind: EVT_FATAL, data: 24'(FATAL_CQE_WRITE)};
      expected[2] = '{kind: EVT_FATAL, data: 24'(FATAL_MSIX_WRITE)};
      expected[3] = '{kind: EVT_SHUTDOWN, data: 24'd0};
      expected[4] = '{kind: EVT_CTRL_RESET, data: 24'd0};
      expected[5] = '{kind: EVT_ENABLED, data: 24'd0};
      if (event_seen.size() != event_start + 6) begin
        fail($sformatf(
             "%0d events after the stopped mailbox, expected 6", event_seen.size() - event_start));
      end else begin
        for (int i = 0; i < 6; i++) begin
          if (event_seen[event_start+i].event_value != expected[i]) begin
            fail($sformatf(
                 "event %0d after the stopped mailbox is %p",
                 i,
                 event_seen[event_start+i].event_value
                 ));
          end
        end
      end
    end
    if (!csts_rdy() || csts_shst() != 2'b00) fail("not ready after the stopped-mailbox sequence");

    // reset alone in the middle of a drain, with the FTL acknowledge left high across it
    write_cc(bar_ctrl_cc & ~CC_EN);
    idle_cycles(2);
    @(negedge clk);
    ftl_nvme_abort_ack = 1'b1;
    rst_n = 1'b0;
    bar_ctrl_cc = '0;
    idle_cycles(1);
    check_reset_state("during rst_n");
    idle_cycles(2);
    rst_n = 1'b1;
    @(negedge clk);
    check_reset_state("after rst_n in a drain");
    enable_and_check(CC_GOOD_RR, "enable after rst_n");
    begin
      int unsigned clear_start;
      clear_start = clear_seen.size();
      drain_start_cycle = cycle;
      write_cc(bar_ctrl_cc & ~CC_EN);
      pulse(mbx_ctrl_reset_ack);
      idle_cycles(10);
      if (clear_seen.size() != clear_start) fail("acknowledge held over rst_n ended the drain");
      ftl_nvme_abort_ack = 1'b0;
      idle_cycles(2);
      ftl_nvme_abort_ack = 1'b1;
      idle_cycles(5);
      if (clear_seen.size() != clear_start + 1) fail("drain did not end after a fresh acknowledge");
      ftl_nvme_abort_ack = 1'b0;
    end

    // CC.SHN and CFS while disabled, from rst_n
    @(negedge clk);
    rst_n = 1'b0;
    bar_ctrl_cc = '0;
    idle_cycles(2);
    rst_n = 1'b1;
    @(negedge clk);
    check_reset_state("after rst_n before the disabled shutdown");
    disabled_shutdown_and_check("shutdown while disabled");
    random_order4(order4);
    drain_and_check(order4, 1'b0, "drain after the disabled shutdown");
    fatal_before_enable_and_check("MSI-X write error while disabled");

    // CC.SHN written around the clear of a controller reset
    shutdown_at_clear_and_check(-2, 1'b0, CC_SHN_NORMAL, "SHN taking effect at C - 2");
    shutdown_at_clear_and_check(-1, 1'b0, CC_SHN_ABRUPT, "SHN taking effect at C - 1");
    shutdown_at_clear_and_check(-1, 1'b1, CC_SHN_ABRUPT, "SHN at C - 1 with a shutdown in force");
    shutdown_at_clear_and_check(0, 1'b0, CC_SHN_RESERVED, "SHN taking effect at C");

    // CC.SHN written during a controller reset
    shutdown_in_reset_and_check(CC_SHN_NORMAL, 1'b1, 1'b1, 1'b0,
                                "SHN with the EN clear, shutdown acknowledge first");
    shutdown_in_reset_and_check(CC_SHN_NORMAL, 1'b1, 1'b0, 1'b0,
                                "SHN with the EN clear, shutdown acknowledge after the clear");
    shutdown_in_reset_and_check(CC_SHN_NORMAL, 1'b0, 1'b1, 1'b0,
                                "SHN in the drain, shutdown acknowledge first");
    shutdown_in_reset_and_check(CC_SHN_NORMAL, 1'b0, 1'b0, 1'b0,
                                "SHN in the drain, shutdown acknowledge after the clear");
    shutdown_in_reset_and_check(CC_SHN_ABRUPT, 1'b1, 1'b0, 1'b0, "abrupt SHN with the EN clear");
    shutdown_in_reset_and_check(CC_SHN_NORMAL, 1'b0, 1'b0, 1'b1, "SHN in the drain, then CC.EN");
    shutdown_in_force_reset_and_check("shutdown in force at CC.EN clear");
    shutdown_event_pending_at_reset_and_check("shutdown event pending at CC.EN clear");

    idle_cycles(20);
    if (errors == 0) begin
      $display("TEST PASS ctrl_fsm");
    end else begin
      $display("TEST FAIL ctrl_fsm: %0d errors", errors);
    end
    $finish;
  end

endmodule
