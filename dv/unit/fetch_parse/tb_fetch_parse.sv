// Unit testbench for okn_sqe_fetch and okn_parse together.
module tb_fetch_parse;
  import okn_pkg::*;

  parameter int unsigned NUM_IO_QUEUES = 8;
  parameter int unsigned NUM_CMD_TAGS = 64;
  parameter int unsigned NUM_FETCH_TAGS = 8;
  parameter string CONFIG_NAME = "small";
  parameter int unsigned RANDOM_COMMANDS = 3000;

  localparam int unsigned NUM_QUEUES = NUM_IO_QUEUES + 1;
  localparam int unsigned NUM_NAMESPACES = 16;
  localparam int unsigned NUM_USED = (NUM_QUEUES < 9) ? NUM_QUEUES : 9;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MUX_REGISTER_CYCLES = 1;
  localparam int unsigned FTL_LATENCY_LIMIT = 12;
  localparam int unsigned FETCH_LATENCY_LIMIT = 2;

  localparam int KIND_FTL = 0;
  localparam int KIND_FWD = 1;
  localparam int KIND_ERR = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // DUT SIGNALS
  logic                                ctrl_all_quiesce = 1'b0;
  logic                                ctrl_all_clear = 1'b0;
  logic                                ctrl_all_qcfg_valid = 1'b0;
  queue_cfg_t                          ctrl_all_qcfg = '0;
  logic                                arb_fetch_admit_valid = 1'b0;
  admit_t                              arb_fetch_admit = '0;
  logic                                fetch_arb_fetched_valid;
  fetched_t                            fetch_arb_fetched;
  logic                                fetch_rd_req_valid;
  logic                                rd_fetch_req_ready = 1'b0;
  rd_req_t                             fetch_rd_req;
  logic                                rd_fetch_rsp_valid = 1'b0;
  logic                                fetch_rd_rsp_ready;
  rd_rsp_t                             rd_fetch_rsp = '0;
  logic                                fetch_parse_sqe_valid;
  fetched_sqe_t                        fetch_parse_sqe;
  logic                                parse_fetch_done_valid;
  fetch_tag_t                          parse_fetch_done;
  logic                                cpl_all_release_valid = 1'b0;
  tag_release_t                        cpl_all_release = '0;
  logic                                fetch_ctrl_fatal;
  ns_entry_t      [NUM_NAMESPACES-1:0] mbx_parse_ns = '0;
  qptr_t          [    NUM_QUEUES-1:0] parse_cpl_sq_head;
  logic                                parse_arb_charge_valid;
  charge_t                             parse_arb_charge;
  logic                                mbx_parse_win_valid = 1'b0;
  cmd_tag_t                            mbx_parse_win_tag = '0;
  logic           [               3:0] mbx_parse_win_dword = '0;
  logic                                parse_mbx_win_valid;
  logic           [              31:0] parse_mbx_win_data;
  logic                                parse_all_xfer_valid;
  xfer_dispatch_t                      parse_all_xfer;
  logic                                parse_cpl_ctx_valid;
  cpl_dispatch_t                       parse_cpl_ctx;
  logic                                nvme_ftl_cmd_valid;
  logic                                ftl_nvme_cmd_ready = 1'b0;
  ftl_cmd_t                            nvme_ftl_cmd;
  logic                                parse_mbx_fwd_valid;
  logic                                mbx_parse_fwd_ready = 1'b0;
  cmd_tag_t                            parse_mbx_fwd;
  logic                                parse_cpl_err_valid;
  logic                                cpl_parse_err_ready = 1'b0;
  tag_status_t                         parse_cpl_err;
  logic                                parse_dm_write_valid;
  logic                                dm_parse_write_ready = 1'b0;
  cmd_tag_t                            parse_dm_write;

  okn_sqe_fetch #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_FETCH_TAGS(NUM_FETCH_TAGS)
  ) u_sqe_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_all_quiesce       (ctrl_all_quiesce),
      .ctrl_all_clear         (ctrl_all_clear),
      .ctrl_all_qcfg_valid    (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg          (ctrl_all_qcfg),
      .arb_fetch_admit_valid  (arb_fetch_admit_valid),
      .arb_fetch_admit        (arb_fetch_admit),
      .fetch_arb_fetched_valid(fetch_arb_fetched_valid),
      .fetch_arb_fetched      (fetch_arb_fetched),
      .fetch_rd_req_valid     (fetch_rd_req_valid),
      .rd_fetch_req_ready     (rd_fetch_req_ready),
      .fetch_rd_req           (fetch_rd_req),
      .rd_fetch_rsp_valid     (rd_fetch_rsp_valid),
      .fetch_rd_rsp_ready     (fetch_rd_rsp_ready),
      .rd_fetch_rsp           (rd_fetch_rsp),
      .fetch_parse_sqe_valid  (fetch_parse_sqe_valid),
      .fetch_parse_sqe        (fetch_parse_sqe),
      .parse_fetch_done_valid (parse_fetch_done_valid),
      .parse_fetch_done       (parse_fetch_done),
      .cpl_all_release_valid  (cpl_all_release_valid),
      .cpl_all_release        (cpl_all_release),
      .fetch_ctrl_fatal       (fetch_ctrl_fatal)
  );

  okn_parse #(
      .NUM_QUEUES    (NUM_QUEUES),
      .NUM_CMD_TAGS  (NUM_CMD_TAGS),
      .NUM_NAMESPACES(NUM_NAMESPACES)
  ) u_parse (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_clear        (ctrl_all_clear),
      .ctrl_all_qcfg_valid   (ctrl_all_qcfg_valid),
      .ctrl_all_qcfg         (ctrl_all_qcfg),
      .mbx_parse_ns          (mbx_parse_ns),
      .fetch_parse_sqe_valid (fetch_parse_sqe_valid),
      .fetch_parse_sqe       (fetch_parse_sqe),
      .parse_fetch_done_valid(parse_fetch_done_valid),
      .parse_fetch_done      (parse_fetch_done),
      .parse_cpl_sq_head     (parse_cpl_sq_head),
      .parse_arb_charge_valid(parse_arb_charge_valid),
      .parse_arb_charge      (parse_arb_charge),
      .mbx_parse_win_valid   (mbx_parse_win_valid),
      .mbx_parse_win_tag     (mbx_parse_win_tag),
      .mbx_parse_win_dword   (mbx_parse_win_dword),
      .parse_mbx_win_valid   (parse_mbx_win_valid),
      .parse_mbx_win_data    (parse_mbx_win_data),
      .parse_all_xfer_valid  (parse_all_xfer_valid),
      .parse_all_xfer        (parse_all_xfer),
      .parse_cpl_ctx_valid   (parse_cpl_ctx_valid),
      .parse_cpl_ctx         (parse_cpl_ctx),
      .nvme_ftl_cmd_valid    (nvme_ftl_cmd_valid),
      .ftl_nvme_cmd_ready    (ftl_nvme_cmd_ready),
      .nvme_ftl_cmd          (nvme_ftl_cmd),
      .parse_mbx_fwd_valid   (parse_mbx_fwd_valid),
      .mbx_parse_fwd_ready   (mbx_parse_fwd_ready),
      .parse_mbx_fwd         (parse_mbx_fwd),
      .parse_cpl_err_valid   (parse_cpl_err_valid),
      .cpl_parse_err_ready   (cpl_parse_err_ready),
      .parse_cpl_err         (parse_cpl_err),
      .parse_dm_write_valid  (parse_dm_write_valid),
      .dm_parse_write_ready  (dm_parse_write_ready),
      .parse_dm_write        (parse_dm_write)
  );

  // TEST BOOKKEEPING
  string phase_name = "reset";
  int    phase_errors = 0;
  int    total_errors = 0;
  string first_reason = "";
  longint cyc = 0;

  function automatic void fail(string reason);
    if (phase_errors == 0) begin
      first_reason = reason;
    end
    phase_errors++;
    total_errors++;
    if (total_errors <= 20) begin
      $display("ERROR [%0d] %s: %s", cyc, phase_name, reason);
    end
  endfunction

  // QUEUE MODEL
  typedef struct {
    bit              enabled;
    bit              urgent;
    int unsigned     qid;
    int unsigned     size;       // entries minus one
    longint unsigned base_page;
    int unsigned     cqid;
    int unsigned     group;
  } sq_model_t;

  sq_model_t           sqm             [    NUM_USED];
  int unsigned         cq_vector       [  NUM_QUEUES];
  int                  used_of_qid     [int unsigned];

  // host ring and admission counters, all counted from queue creation
  logic        [255:0] host_mem        [longint unsigned];
  nvme_sqe_t           ring_sqe        [    NUM_USED]     [int unsigned];
  bit                  ring_error      [    NUM_USED]     [int unsigned];
  bit                  ring_discard    [    NUM_USED]     [int unsigned];
  longint              ring_beat_cycle [    NUM_USED]     [int unsigned];
  nvme_sqe_t           host_backlog    [    NUM_USED]     [$];
  int unsigned         written_cnt     [    NUM_USED];
  int unsigned         admitted_cnt    [    NUM_USED];
  int unsigned         issued_cnt      [    NUM_USED];
  int unsigned         emitted_cnt     [    NUM_USED];
  int unsigned         fetch_ptr       [    NUM_USED];
  int unsigned         write_ptr       [    NUM_USED];
  int unsigned         emit_ptr        [    NUM_USED];
  longint              admit_cycle_hist[    NUM_USED]     [$];
  int unsigned         admit_total_hist[    NUM_USED]     [$];
  int unsigned         head_expect     [    NUM_USED]     [$];
  int unsigned         charge_expect   [    NUM_USED]     [$];
  qptr_t               head_seen       [  NUM_QUEUES];

  // command tag pool as admission sees it
  int                  tags_reserved;
  int                  tags_held;
  bit                  tag_held        [NUM_CMD_TAGS];

  // per-command records by command tag
  typedef struct {
    int          used;
    int unsigned index;
    nvme_sqe_t   sqe;
    int          kind;
    logic [7:0]  sc;
    longint      length;
    int unsigned unit_count;
    bit          ctx_seen;
    bit          ftl_seen;
    bit          dm_seen;
    longint      beat_cycle;
  } cmd_rec_t;

  cmd_rec_t rec[NUM_CMD_TAGS];

  // host read tracking by fetch tag
  typedef struct {
    bit              active;
    bit              done;
    int              used;
    int unsigned     start;
    int unsigned     count;
    int unsigned     first;       // entries of the first read of a split fetch
    int unsigned     rest;        // entries of its second read, not yet requested
    int unsigned     beats_sent;
    int unsigned     emitted;
    longint          ready_cycle;
    longint unsigned addr;
    int              error_beat;
    bit              error_seen;
    bit              discard_seen;
    bit              normal;
  } read_rec_t;

  read_rec_t                    rd                        [64];

  // test knobs set by the phases
  int                           admit_percent = 0;
  int                           req_ready_percent = 100;
  int                           beat_percent = 100;
  int                           ftl_ready_percent = 100;
  int                           fwd_ready_percent = 100;
  int                           err_ready_percent = 100;
  int                           dm_ready_percent = 100;
  int                           error_per_mille = 0;
  int                           latency_min = 2;
  int                           latency_max = 20;
  int                           release_delay_max = 20;
  bit                           host_writes = 1'b1;

  // measurements
  int                           fatal_expected = 0;
  int                           fatal_seen = 0;
  int                           max_ftl_latency = 0;
  int                           max_fetch_latency = 0;
  int                           sqe_back_to_back = 0;
  int                           interleaved_beats = 0;
  int                           wrap_fetches = 0;
  int                           page_limited_fetches = 0;  // split at the page end
  int                           recycled_tags = 0;
  int                           forwarded = 0;
  int                           errored = 0;
  int                           issued_ftl = 0;
  int                           reserved_fetch_tags = 0;
  int                           shared_tags_exhausted = 0;
  int                           admit_script              [ $];
  bit                           record_order = 1'b0;
  int                           request_order             [ $];
  bit                           measure_latency = 1'b0;
  bit        [NUM_CMD_TAGS-1:0] tag_ever_used;

  function automatic int unsigned qid_of(int unsigned u);
    if (u == 0) begin
      return 0;
    end
    return 1 + ((u - 1) * (NUM_QUEUES - 2)) / (NUM_USED - 2);
  endfunction

  function automatic int unsigned ring_entries(int unsigned u);
    return sqm[u].size + 1;
  endfunction

  function automatic longint unsigned entry_addr(int unsigned u, int unsigned index);
    return ((sqm[u].base_page + longint'(index >> 6)) << 12) + longint'((index & 63) * 64);
  endfunction

  // REFERENCE CLASSIFICATION
  function automatic void classify(input nvme_sqe_t s, input int unsigned qid, output int kind,
                                   output logic [7:0] sc, output longint length,
                                   output int unsigned unit_count);
    logic      [64:0] end_lba;
    longint           pages;
    longint           block_bytes;
    bit               rw;
    bit               ns_ok;
    ns_entry_t        ns;

    kind       = KIND_FTL;
    sc         = SC_SUCCESS;
    length     = 0;
    unit_count = 0;
    if (qid == 0 || s.fuse != 0 || !(s.opcode inside {OPC_READ, OPC_WRITE, OPC_FLUSH})) begin
      kind = KIND_FWD;
      return;
    end
    rw = (s.opcode == OPC_READ) || (s.opcode == OPC_WRITE);
    ns = '0;
    if (s.nsid >= 1 && s.nsid <= NUM_NAMESPACES) begin
      ns = mbx_parse_ns[s.nsid-1];
    end
    ns_ok = ns.active || ((s.opcode == OPC_FLUSH) && (s.nsid == 32'hFFFF_FFFF));
    block_bytes = ns.lba_4k ? 4096 : 512;
    length = (longint'(s.cdw12[15:0]) + 1) * block_bytes;
    end_lba = {1'b0, s.cdw11, s.cdw10} + 65'(s.cdw12[15:0]) + 65'd1;
    pages = (longint'(s.prp1[11:0]) + length + 4095) / 4096;
    if (s.psdt != 0) begin
      kind = KIND_ERR;
      sc   = SC_INVALID_FIELD;
    end else if (!ns_ok) begin
      kind = KIND_ERR;
      sc   = SC_INVALID_NAMESPACE;
    end else if (rw && end_lba > 65'(ns.size_lba)) begin
      kind = KIND_ERR;
      sc   = SC_LBA_OUT_OF_RANGE;
    end else if (rw && length > (1 << 20)) begin
      kind = KIND_ERR;
      sc   = SC_INVALID_FIELD;
    end else if (rw && (s.prp1[1:0] != 0 || (pages == 2 && s.prp2[11:0] != 0)
        || (pages > 2 && s.prp2[2:0] != 0))) begin
      kind = KIND_ERR;
      sc   = SC_INVALID_PRP_OFFSET;
    end
    if (kind != KIND_FTL || !rw) begin
      length = 0;
    end
    unit_count = int'(length / 512);
  endfunction

  // SQE BUILDERS
  function automatic nvme_sqe_t random_bits_sqe();
    nvme_sqe_t s;
    for (int d = 0; d < 16; d++) begin
      s[d*32+:32] = $urandom;
    end
    return s;
  endfunction

  function automatic nvme_sqe_t make_rw(logic [7:0] opcode, int unsigned nsid,
                                        longint unsigned slba, int unsigned nlb,
                                        longint unsigned prp1, longint unsigned prp2);
    nvme_sqe_t s;
    s        = random_bits_sqe();
    s.opcode = opcode;
    s.fuse   = 2'd0;
    s.psdt   = 2'd0;
    s.nsid   = nsid;
    s.cdw10  = slba[31:0];
    s.cdw11  = slba[63:32];
    s.cdw12  = {s.cdw12[31:16], 16'(nlb)};
    s.prp1   = prp1;
    s.prp2   = prp2;
    return s;
  endfunction

  function automatic nvme_sqe_t random_io_sqe();
    nvme_sqe_t             s;
    int unsigned           pick;
    int unsigned           nsid;
    int unsigned           nlb;
    longint unsigned       slba;
    longint unsigned       prp1;
    longint unsigned       prp2;
    logic            [7:0] opcode;

    pick   = $urandom_range(0, 99);
    nsid   = (($urandom_range(0, 3) == 0) ? 2 : 1);
    opcode = ($urandom_range(0, 1) == 0) ? OPC_READ : OPC_WRITE;
    prp1   = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_FFFC;
    prp2   = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
    if (pick < 35) begin
      // PRP1-only transfers
      nlb  = $urandom_range(0, 3);
      prp1 = (prp1 & 64'hFFFF_FFFF_FFFF_F000) | 64'($urandom_range(0, 511) * 4);
      slba = $urandom_range(0, 900);
      s    = make_rw(opcode, 1, slba, nlb, prp1, prp2);
    end else if (pick < 50) begin
      // longer transfers, some past MDTS
      nlb  = $urandom_range(0, 2100);
      slba = $urandom_range(0, 1000);
      if ($urandom_range(0, 1) == 0) begin
        prp2 = prp2 | 64'($urandom_range(0, 511) * 8);
      end
      s = make_rw(opcode, nsid == 2 ? 4 : 1, slba, nlb, prp1, prp2);
      if ($urandom_range(0, 3) == 0) begin
        s.nsid = 4;
        s.cdw12[15:0] = 16'($urandom_range(200, 300));
      end
    end else if (pick < 58) begin
      s = make_rw(OPC_FLUSH, 1, 0, 0, prp1, prp2);
      case ($urandom_range(
          0, 4
      ))
        0: s.nsid = 32'hFFFF_FFFF;
        1: s.nsid = 3;
        2: s.nsid = 0;
        3: s.nsid = $urandom;
        default: s.nsid = $urandom_range(1, 16);
      endcase
    end else if (pick < 68) begin
      s = random_bits_sqe();
      case ($urandom_range(
          0, 2
      ))
        0: s.fuse = 2'($urandom_range(1, 3));
        1: begin
          s.opcode = 8'($urandom_range(3, 255));
        end
        default: begin
          s.opcode = 8'h05;
          s.psdt   = 2'($urandom_range(1, 3));
        end
      endcase
    end else begin
      // near the limits of each check
      s = make_rw(opcode, 1, $urandom_range(0, 1000), $urandom_range(0, 40), prp1, prp2);
      case ($urandom_range(
          0, 9
      ))
        0: s.psdt = 2'($urandom_range(1, 3));
        1: s.nsid = $urandom_range(0, 20);
        2: begin
          s.nsid  = 5;
          s.cdw11 = 32'h0000_0001;
          s.cdw10 = 32'hFFFF_FFF0 + 32'($urandom_range(0, 15));
        end
        3: begin
          s.nsid  = 6;
          s.cdw11 = 32'hFFFF_FFFF;
          s.cdw10 = $urandom;
        end
        4: s.prp1[1:0] = 2'($urandom_range(0, 3));
        5: begin
          s.prp1 = (s.prp1 & 64'hFFFF_FFFF_FFFF_F000) | 64'($urandom_range(3000, 4095) & 12'hFFC);
          s.cdw12[15:0] = 16'($urandom_range(0, 9));
          s.prp2[11:0] = ($urandom_range(0, 1) == 0) ? 12'h000 : 12'($urandom_range(0, 4095));
        end
        6: begin
          s.cdw12[15:0] = 16'($urandom_range(8, 40));
          s.prp2[11:0]  = 12'($urandom_range(0, 4095));
        end
        7: s.cdw12[15:0] = 16'($urandom_range(2040, 2060));
        8: begin
          s.nsid = 2;
          s.cdw12[15:0] = 16'($urandom_range(250, 260));
          s.cdw10 = 32'($urandom_range(700, 999));
        end
        default: begin
          s.nsid = 5;
          s.cdw11 = 32'h0000_0001;
          s.cdw10 = 32'hFFFF_FF00;
          s.cdw12[15:0] = 16'($urandom_range(0, 300));
        end
      endcase
    end
    return s;
  endfunction

  function automatic nvme_sqe_t random_admin_sqe();
    nvme_sqe_t s;
    s = random_bits_sqe();
    s.opcode = ($urandom_range(0, 1) == 0) ? 8'($urandom_range(0, 2)) : 8'($urandom);
    return s;
  endfunction

  // NAMESPACES
  task automatic load_namespaces();
    ns_entry_t e;
    for (int n = 0; n < NUM_NAMESPACES; n++) begin
      e               = '0;
      e.active        = ($urandom_range(0, 2) != 0);
      e.lba_4k        = $urandom_range(0, 1);
      e.size_lba      = 48'($urandom_range(1, 1 << 20));
      mbx_parse_ns[n] = e;
    end
    mbx_parse_ns[0] = '{active: 1'b1, lba_4k: 1'b0, size_lba: 48'd1000};
    mbx_parse_ns[1] = '{active: 1'b1, lba_4k: 1'b1, size_lba: 48'd1000};
    mbx_parse_ns[2] = '{active: 1'b0, lba_4k: 1'b0, size_lba: 48'd1000};
    mbx_parse_ns[3] = '{active: 1'b1, lba_4k: 1'b1, size_lba: 48'd1000};
    mbx_parse_ns[4] = '{active: 1'b1, lba_4k: 1'b0, size_lba: 48'h0001_0000_0005};
    mbx_parse_ns[5] = '{active: 1'b1, lba_4k: 1'b0, size_lba: 48'hFFFF_FFFF_FFFF};
  endtask

  // QUEUE CONFIGURATION
  task automatic broadcast(queue_cfg_t cfg);
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b1;
    ctrl_all_qcfg       <= cfg;
    @(posedge clk);
    ctrl_all_qcfg_valid <= 1'b0;
  endtask

  task automatic create_queue(int unsigned u, int unsigned size, bit urgent,
                              longint unsigned base_page);
    queue_cfg_t  cfg;
    int unsigned qid;
    qid            = qid_of(u);

    cfg            = '0;
    cfg.op         = QOP_CREATE;
    cfg.is_cq      = 1'b1;
    cfg.qid        = qid_t'(qid);
    cfg.vector     = vec_t'($urandom_range(0, 255));
    cfg.ien        = 1'b1;
    cq_vector[qid] = cfg.vector;
    broadcast(cfg);

    cfg              = '0;
    cfg.op           = QOP_CREATE;
    cfg.is_cq        = 1'b0;
    cfg.qid          = qid_t'(qid);
    cfg.base_page    = base_page;
    cfg.size         = qptr_t'(size);
    cfg.prio         = urgent ? PRIO_URGENT : sq_prio_e'($urandom_range(1, 3));
    cfg.cqid         = qid_t'(qid);
    cfg.group        = group_t'($urandom_range(0, 63));

    sqm[u].enabled   = 1'b0;
    sqm[u].urgent    = urgent || (u == 0);
    sqm[u].qid       = qid;
    sqm[u].size      = size;
    sqm[u].base_page = base_page;
    sqm[u].cqid      = qid;
    sqm[u].group     = cfg.group;
    used_of_qid[qid] = u;
    written_cnt[u]   = 0;
    admitted_cnt[u]  = 0;
    issued_cnt[u]    = 0;
    emitted_cnt[u]   = 0;
    fetch_ptr[u]     = 0;
    write_ptr[u]     = 0;
    emit_ptr[u]      = 0;
    head_seen[qid]   = '0;
    admit_cycle_hist[u].delete();
    admit_total_hist[u].delete();
    head_expect[u].delete();
    charge_expect[u].delete();
    ring_sqe[u].delete();
    ring_error[u].delete();
    ring_discard[u].delete();
    ring_beat_cycle[u].delete();
    host_backlog[u].delete();
    broadcast(cfg);

    // the queue takes part once its head reads zero after the CREATE
    repeat (2) @(posedge clk);
    head_seen[qid] = '0;
    sqm[u].enabled = 1'b1;
  endtask

  task automatic create_all_queues();
    int unsigned sizes[9];
    longint unsigned bases[9];
    sizes = '{15, 1, 10, 70, 200, 63, 4095, 100, 7};
    bases = '{
        64'h0_0000_0100,
        64'h0_0000_0200,
        64'h0_0000_03FF,
        64'h0_1FFF_FFFF,
        64'hF_FFFF_FFFF_FFC0,
        64'h0_0000_1000,
        64'h0_07FF_FFF8,
        64'h0_0000_2003,
        64'h0_0000_3000
    };
    reserved_fetch_tags = 0;
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      create_queue(u, sizes[u], (u == 5) || (u == 8), bases[u]);
      if (sqm[u].urgent) begin
        reserved_fetch_tags++;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // MODEL STEP, ONE CALL PER CLOCK EDGE
  bit            req_seen_prev;
  bit            req_accepted_prev;
  longint        req_first_cycle;
  longint        release_due             [$];
  int            release_tag_q           [$];
  int            window_tag_q            [$];
  int            window_dword;
  longint        window_due              [$];
  logic   [31:0] window_expect           [$];
  longint        last_sqe_cycle = -10;
  bit            quiesce_seen = 1'b0;
  int            normal_reads_active = 0;

  function automatic int unsigned admitted_upto(int unsigned u, longint c);
    int unsigned total = 0;
    for (int i = 0; i < admit_cycle_hist[u].size(); i++) begin
      if (admit_cycle_hist[u][i] <= c) begin
        total = admit_total_hist[u][i];
      end
    end
    return total;
  endfunction

  function automatic int pool_free();
    return int'(NUM_CMD_TAGS) - tags_reserved - tags_held;
  endfunction

  function automatic bit dut_quiet();
    for (int t = 0; t < 64; t++) begin
      if (rd[t].active) begin
        return 1'b0;
      end
    end
    return (tags_held == 0) && (tags_reserved == 0) && (release_due.size() == 0)
        && (window_tag_q.size() == 0);
  endfunction

  // the controller reset drain leaves admitted entries unfetched
  function automatic bit drain_quiet();
    for (int t = 0; t < 64; t++) begin
      if (rd[t].active && !(rd[t].rest != 0 && rd[t].beats_sent == 2 * rd[t].first)) begin
        return 1'b0;
      end
    end
    return (tags_held == 0) && (release_due.size() == 0) && (window_tag_q.size() == 0);
  endfunction

  // completion of a command, release after a random delay
  function automatic void complete(int tag);
    release_due.push_back(cyc + longint'($urandom_range(1, release_delay_max)));
    release_tag_q.push_back(tag);
  endfunction

  task automatic check_request();
    int unsigned     u;
    int unsigned     expect_n;
    int unsigned     ring_end;
    int unsigned     page_end;
    int unsigned     pending;
    int unsigned     n;
    int              tag;
    longint unsigned addr;
    bit              found;

    addr  = fetch_rd_req.addr;
    tag   = int'(fetch_rd_req.tag);
    n     = (int'(fetch_rd_req.len) + 1) / 2;
    found = 1'b0;

    // second read of a split fetch, on the same tag at the page end
    if (rd[tag].active && rd[tag].rest != 0) begin
      if (addr != rd[tag].addr + 64 * longint'(rd[tag].first) || addr[11:0] != 0 || n != rd[tag].rest)
      begin
        fail($sformatf("second read of tag %0d at %h of %0d entries, expected %h and %0d", tag,
                       addr, n, rd[tag].addr + 64 * longint'(rd[tag].first), rd[tag].rest));
      end
      if (!fetch_arb_fetched_valid || int'(fetch_arb_fetched.count) != n) begin
        fail("fetched report does not match the second read");
      end
      rd[tag].rest = 0;
      return;
    end
    u     = 0;
    for (int unsigned k = 0; k < NUM_USED; k++) begin
      if (sqm[k].enabled && addr == entry_addr(k, fetch_ptr[k])) begin
        found = 1'b1;
        u     = k;
      end
    end
    if (!found) begin
      fail($sformatf("read address %h matches no queue's fetch pointer", addr));
      return;
    end
    if (fetch_rd_req.len[0] != 1'b1) begin
      fail($sformatf("read length %0d is not a whole number of entries", fetch_rd_req.len));
    end

    if (rd[tag].active) begin
      fail($sformatf("fetch tag %0d reused while outstanding", tag));
    end
    ring_end = ring_entries(u) - fetch_ptr[u];
    page_end = 64 - (fetch_ptr[u] % 64);
    pending  = admitted_upto(u, req_first_cycle - 2) - issued_cnt[u];
    expect_n = 8;
    if (ring_end < expect_n) expect_n = ring_end;
    if (pending < expect_n) expect_n = pending;
    if (n != ((page_end < expect_n) ? page_end : expect_n)) begin
      fail($sformatf(
           "queue %0d read of %0d entries, expected %0d (pending %0d ring %0d page %0d)",
           sqm[u].qid,
           n,
           (page_end < expect_n) ? page_end : expect_n,
           pending,
           ring_end,
           page_end
           ));
    end
    if (ring_end == expect_n && expect_n < 8 && expect_n < pending) begin
      wrap_fetches++;
    end
    if (page_end < expect_n) begin
      page_limited_fetches++;
    end
    if (!fetch_arb_fetched_valid || fetch_arb_fetched.qid != qid_t'(sqm[u].qid)
        || int'(fetch_arb_fetched.count) != n) begin
      fail("fetched report does not match the accepted read");
    end

    rd[tag].active       = 1'b1;
    rd[tag].done         = 1'b0;
    rd[tag].used         = u;
    rd[tag].start        = fetch_ptr[u];
    rd[tag].count        = expect_n;
    rd[tag].first        = n;
    rd[tag].rest         = expect_n - n;
    rd[tag].beats_sent   = 0;
    rd[tag].emitted      = 0;
    rd[tag].ready_cycle  = cyc + longint'($urandom_range(latency_min, latency_max));
    rd[tag].addr         = addr;
    rd[tag].error_beat   = -1;
    rd[tag].error_seen   = 1'b0;
    rd[tag].discard_seen = 1'b0;
    rd[tag].normal       = !sqm[u].urgent;
    if ($urandom_range(0, 999) < error_per_mille) begin
      rd[tag].error_beat = $urandom_range(0, 2 * expect_n - 1);
    end
    if (rd[tag].normal) begin
      normal_reads_active++;
      if (normal_reads_active == int'(NUM_FETCH_TAGS) - reserved_fetch_tags) begin
        shared_tags_exhausted++;
      end
      if (normal_reads_active > int'(NUM_FETCH_TAGS) - reserved_fetch_tags) begin
        fail($sformatf(
             "%0d normal fetches outstanding, only %0d tags are shared",
             normal_reads_active,
             int'(NUM_FETCH_TAGS) - reserved_fetch_tags
             ));
      end
    end
    if (measure_latency) begin
      if (req_first_cycle - (admit_cycle_hist[u][admit_cycle_hist[u].size()-1]) > max_fetch_latency)
      begin
        max_fetch_latency = int'(req_first_cycle - admit_cycle_hist[u][admit_cycle_hist[u].size()-1]);
      end
    end
    if (record_order) begin
      request_order.push_back(u);
    end
    issued_cnt[u] += expect_n;
    fetch_ptr[u] = (fetch_ptr[u] + expect_n) % ring_entries(u);
  endtask

  task automatic check_sqe();
    int unsigned       u;
    int unsigned       index;
    int                tag;
    int                ftag;
    int                kind;
    logic        [7:0] sc;
    longint            length;
    int unsigned       unit_count;
    bit                exp_error;
    bit                exp_discard;

    if (!used_of_qid.exists(int'(fetch_parse_sqe.qid))) begin
      fail($sformatf("SQE for unknown queue %0d", fetch_parse_sqe.qid));
      return;
    end
    u     = used_of_qid[int'(fetch_parse_sqe.qid)];
    index = fetch_parse_sqe.sq_index;
    ftag  = int'(fetch_parse_sqe.fetch_tag);
    if (index != emit_ptr[u]) begin
      fail($sformatf("queue %0d SQE index %0d, expected %0d", sqm[u].qid, index, emit_ptr[u]));
    end
    emit_ptr[u] = (emit_ptr[u] + 1) % ring_entries(u);
    if (!ring_sqe[u].exists(index)) begin
      fail($sformatf("queue %0d SQE index %0d was never written", sqm[u].qid, index));
      return;
    end
    if (fetch_parse_sqe.sqe != ring_sqe[u][index]) begin
      fail($sformatf("queue %0d SQE index %0d content differs from host memory", sqm[u].qid, index
           ));
    end
    exp_error   = ring_error[u][index];
    exp_discard = ring_discard[u][index];
    if (fetch_parse_sqe.error != exp_error || fetch_parse_sqe.discard != exp_discard) begin
      fail($sformatf(
           "queue %0d SQE %0d flags error %0d discard %0d, expected %0d %0d",
           sqm[u].qid,
           index,
           fetch_parse_sqe.error,
           fetch_parse_sqe.discard,
           exp_error,
           exp_discard
           ));
    end
    if (!rd[ftag].active || rd[ftag].used != int'(u)) begin
      fail($sformatf("SQE carries fetch tag %0d, which is not this queue's read", ftag));
    end else begin
      rd[ftag].emitted++;
      if (fetch_parse_sqe.last != (rd[ftag].emitted == rd[ftag].count)) begin
        fail($sformatf(
             "last flag %0d on entry %0d of %0d",
             fetch_parse_sqe.last,
             rd[ftag].emitted,
             rd[ftag].count
             ));
      end
    end
    if (cyc - 1 == last_sqe_cycle) begin
      sqe_back_to_back++;
    end
    last_sqe_cycle = cyc;
    emitted_cnt[u]++;
    tags_reserved--;
    head_expect[u].push_back((index + 1) % ring_entries(u));

    classify(fetch_parse_sqe.sqe, sqm[u].qid, kind, sc, length, unit_count);
    if (sqm[u].qid != 0) begin
      charge_expect[u].push_back((exp_error || exp_discard) ? 0 : unit_count);
    end
    if (exp_error || exp_discard) begin
      return;
    end

    tag = int'(fetch_parse_sqe.tag);
    if (tag >= int'(NUM_CMD_TAGS) || tag_held[tag]) begin
      fail($sformatf("command tag %0d handed out while held", tag));
      return;
    end
    if (tag_ever_used[tag]) begin
      recycled_tags++;
    end
    tag_ever_used[tag] = 1'b1;
    tag_held[tag]      = 1'b1;
    tags_held++;
    rec[tag].used       = u;
    rec[tag].index      = index;
    rec[tag].sqe        = fetch_parse_sqe.sqe;
    rec[tag].kind       = kind;
    rec[tag].sc         = sc;
    rec[tag].length     = length;
    rec[tag].unit_count = unit_count;
    rec[tag].ctx_seen   = 1'b0;
    rec[tag].ftl_seen   = 1'b0;
    rec[tag].dm_seen    = 1'b0;
    rec[tag].beat_cycle = ring_beat_cycle[u][index];
  endtask

  task automatic check_ctx();
    int tag;
    int u;
    tag = int'(parse_cpl_ctx.tag);
    if (!tag_held[tag] || rec[tag].ctx_seen) begin
      fail($sformatf("context for tag %0d that is not waiting for one", tag));
      return;
    end
    u = rec[tag].used;
    rec[tag].ctx_seen = 1'b1;
    if (parse_cpl_ctx.ctx.sqid != qid_t'(sqm[u].qid) || parse_cpl_ctx.ctx.cqid != qid_t'(sqm[u].cqid)
        || parse_cpl_ctx.ctx.cid != rec[tag].sqe.cid
        || parse_cpl_ctx.ctx.data_done_preset != (rec[tag].length == 0)) begin
      fail($sformatf("completion context of tag %0d differs", tag));
    end
    if (parse_all_xfer_valid != (rec[tag].length != 0)) begin
      fail($sformatf(
           "transfer context of tag %0d %s", tag, parse_all_xfer_valid ? "not expected" : "missing"
           ));
    end else if (parse_all_xfer_valid) begin
      if (parse_all_xfer.tag != cmd_tag_t'(tag)
          || parse_all_xfer.xfer.dir != ((rec[tag].sqe.opcode == OPC_READ) ? DIR_TO_HOST : DIR_TO_DEV)
          || longint'(parse_all_xfer.xfer.length) != rec[tag].length
          || parse_all_xfer.xfer.prp1 != rec[tag].sqe.prp1
          || parse_all_xfer.xfer.prp2 != rec[tag].sqe.prp2
          || parse_all_xfer.xfer.awid != awid_t'(cq_vector[sqm[u].cqid] % 16)
          || parse_all_xfer.xfer.group != group_t'(sqm[u].group)) begin
        fail($sformatf("transfer context of tag %0d differs", tag));
      end
    end
  endtask

  task automatic check_ftl(int tag);
    if (!tag_held[tag] || rec[tag].kind != KIND_FTL || rec[tag].ftl_seen || !rec[tag].ctx_seen) begin
      fail($sformatf("FTL command for tag %0d not expected", tag));
      return;
    end
    rec[tag].ftl_seen = 1'b1;
    issued_ftl++;
    if (nvme_ftl_cmd.opcode != rec[tag].sqe.opcode || nvme_ftl_cmd.nsid != rec[tag].sqe.nsid
        || nvme_ftl_cmd.slba != {rec[tag].sqe.cdw11, rec[tag].sqe.cdw10}
        || nvme_ftl_cmd.nlb != rec[tag].sqe.cdw12[15:0]) begin
      fail($sformatf("FTL descriptor of tag %0d differs", tag));
    end
    if (rec[tag].sqe.opcode != OPC_WRITE || rec[tag].dm_seen) begin
      complete(tag);
    end
  endtask

  task automatic check_dm(int tag);
    if (!tag_held[tag] || rec[tag].kind != KIND_FTL || rec[tag].sqe.opcode != OPC_WRITE
        || rec[tag].dm_seen || !rec[tag].ctx_seen) begin
      fail($sformatf("data mover write for tag %0d not expected", tag));
      return;
    end
    rec[tag].dm_seen = 1'b1;
    if (rec[tag].ftl_seen) begin
      complete(tag);
    end
  endtask

  task automatic check_fwd(int tag);
    if (!tag_held[tag] || rec[tag].kind != KIND_FWD || !rec[tag].ctx_seen) begin
      fail($sformatf("forward of tag %0d not expected", tag));
      return;
    end
    forwarded++;
    window_tag_q.push_back(tag);
  endtask

  task automatic check_err(int tag);
    if (!tag_held[tag] || rec[tag].kind != KIND_ERR || !rec[tag].ctx_seen) begin
      fail($sformatf("error completion of tag %0d not expected", tag));
      return;
    end
    errored++;
    if (parse_cpl_err.status.sc != rec[tag].sc || parse_cpl_err.status.sct != SCT_GENERIC
        || !parse_cpl_err.status.dnr || parse_cpl_err.status.more || parse_cpl_err.status.crd != 0)
    begin
      fail($sformatf("tag %0d status %h, expected code %h", tag, parse_cpl_err.status, rec[tag].sc
           ));
    end
    complete(tag);
  endtask

  task automatic check_done(int ftag);
    if (!rd[ftag].active || rd[ftag].done) begin
      fail($sformatf("fetch done for fetch tag %0d not outstanding", ftag));
      return;
    end
    if (rd[ftag].emitted != rd[ftag].count) begin
      fail($sformatf(
           "fetch done for tag %0d after %0d of %0d entries", ftag, rd[ftag].emitted, rd[ftag].count
           ));
    end
    rd[ftag].done   = 1'b1;
    rd[ftag].active = 1'b0;
    if (rd[ftag].normal) begin
      normal_reads_active--;
    end
  endtask

  task automatic check_charge();
    int unsigned u;
    if (!used_of_qid.exists(int'(parse_arb_charge.qid)) || parse_arb_charge.qid == 0) begin
      fail($sformatf("charge for queue %0d", parse_arb_charge.qid));
      return;
    end
    u = used_of_qid[int'(parse_arb_charge.qid)];
    if (charge_expect[u].size() == 0) begin
      fail($sformatf("unexpected charge on queue %0d", parse_arb_charge.qid));
    end else if (int'(parse_arb_charge.length_units) != int'(charge_expect[u].pop_front())) begin
      fail($sformatf(
           "charge on queue %0d of %0d unit_count differs",
           parse_arb_charge.qid,
           parse_arb_charge.length_units
           ));
    end
  endtask

  task automatic check_heads();
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      int unsigned qid;
      qid = sqm[u].qid;
      if (!sqm[u].enabled) begin
        head_seen[qid] = parse_cpl_sq_head[qid];
      end else if (parse_cpl_sq_head[qid] != head_seen[qid]) begin
        if (head_expect[u].size() == 0) begin
          fail($sformatf("queue %0d head moved to %0d unexpectedly", qid, parse_cpl_sq_head[qid]));
        end else if (int'(parse_cpl_sq_head[qid]) != int'(head_expect[u].pop_front())) begin
          fail($sformatf("queue %0d head %0d differs", qid, parse_cpl_sq_head[qid]));
        end
        head_seen[qid] = parse_cpl_sq_head[qid];
      end
    end
  endtask

  // host writes SQEs into free ring slots
  task automatic host_write();
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      if (sqm[u].enabled && host_backlog[u].size() != 0
          && (written_cnt[u] - emitted_cnt[u]) < sqm[u].size) begin
        nvme_sqe_t       s;
        longint unsigned a;
        s                         = host_backlog[u].pop_front();
        a                         = entry_addr(u, write_ptr[u]);
        host_mem[a>>5]            = s[255:0];
        host_mem[(a>>5)+1]        = s[511:256];
        ring_sqe[u][write_ptr[u]] = s;
        write_ptr[u]              = (write_ptr[u] + 1) % ring_entries(u);
        written_cnt[u]++;
      end
    end
  endtask

  // behavioural admission
  task automatic admit_drive();
    int unsigned u;
    int unsigned avail;
    int unsigned unfetched;
    int unsigned n;
    int unsigned limit;
    arb_fetch_admit_valid <= 1'b0;
    if (ctrl_all_quiesce) begin
      return;
    end
    if (admit_script.size() != 0) begin
      // scripted admissions of one entry each, in list order
      u = admit_script[0];
      if (written_cnt[u] == admitted_cnt[u] || pool_free() <= 0) begin
        return;
      end
      void'(admit_script.pop_front());
      limit = 1;
    end else begin
      if ($urandom_range(0, 99) >= admit_percent) begin
        return;
      end
      u = $urandom_range(0, NUM_USED - 1);
      limit = 8;
    end
    if (!sqm[u].enabled) begin
      return;
    end
    avail     = written_cnt[u] - admitted_cnt[u];
    unfetched = admitted_cnt[u] - issued_cnt[u];
    if (avail == 0 || unfetched >= 8 || pool_free() <= 0) begin
      return;
    end
    if (avail < limit) limit = avail;
    if (pool_free() < int'(limit)) limit = pool_free();
    n = $urandom_range(1, limit);
    arb_fetch_admit_valid  <= 1'b1;
    arb_fetch_admit.qid    <= qid_t'(sqm[u].qid);
    arb_fetch_admit.count  <= admit_cnt_t'(n);
    arb_fetch_admit.admin  <= (u == 0);
    arb_fetch_admit.urgent <= sqm[u].urgent && (u != 0);
    admitted_cnt[u] += n;
    tags_reserved += n;
    admit_cycle_hist[u].push_back(cyc);
    admit_total_hist[u].push_back(admitted_cnt[u]);
  endtask

  // behavioural read mux and host memory
  task automatic host_return();
    int candidates[$];
    int t;
    int beat;
    int unsigned u;
    int unsigned entry;
    longint unsigned a;
    static int last_tag = -1;
    rd_fetch_rsp_valid <= 1'b0;
    for (int k = 0; k < 64; k++) begin
      if (rd[k].active && rd[k].beats_sent < 2 * (rd[k].rest != 0 ? rd[k].first : rd[k].count)
          && rd[k].ready_cycle <= cyc) begin
        candidates.push_back(k);
      end
    end
    if (candidates.size() == 0 || $urandom_range(0, 99) >= beat_percent) begin
      return;
    end
    t    = candidates[$urandom_range(0, candidates.size() - 1)];
    beat = int'(rd[t].beats_sent);
    u    = rd[t].used;
    a    = rd[t].addr + longint'(beat * 32);
    if (last_tag != -1 && last_tag != t && rd[last_tag].active && rd[last_tag].beats_sent[0]) begin
      interleaved_beats++;
    end
    last_tag = t;
    rd_fetch_rsp_valid   <= 1'b1;
    rd_fetch_rsp.tag     <= rd_tag_t'(t);
    rd_fetch_rsp.data    <= host_mem.exists(a >> 5) ? host_mem[a>>5] : '0;
    rd_fetch_rsp.last    <= (beat == int'(2 * rd[t].count - 1)) || (beat == int'(2 * rd[t].first - 1));
    rd_fetch_rsp.discard <= ctrl_all_quiesce;
    rd_fetch_rsp.resp    <= AXI_RESP_OKAY;
    if (beat == rd[t].error_beat) begin
      rd_fetch_rsp.resp <= ($urandom_range(0, 1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      rd[t].error_seen = 1'b1;
      if (!ctrl_all_quiesce) begin
        fatal_expected++;
      end
    end
    if (ctrl_all_quiesce) begin
      rd[t].discard_seen = 1'b1;
    end
    if (beat % 2 == 1) begin
      entry                     = (rd[t].start + beat / 2) % ring_entries(u);
      ring_error[u][entry]      = rd[t].error_seen;
      ring_discard[u][entry]    = rd[t].discard_seen;
      ring_beat_cycle[u][entry] = cyc;
    end
    rd[t].beats_sent++;
  endtask

  task automatic window_drive();
    mbx_parse_win_valid <= 1'b0;
    if (window_tag_q.size() == 0) begin
      return;
    end
    mbx_parse_win_valid <= 1'b1;
    mbx_parse_win_tag   <= cmd_tag_t'(window_tag_q[0]);
    mbx_parse_win_dword <= 4'(window_dword);
    window_due.push_back(cyc + 3);
    window_expect.push_back(rec[window_tag_q[0]].sqe[window_dword*32+:32]);
    if (window_dword == 15) begin
      complete(window_tag_q.pop_front());
      window_dword = 0;
    end else begin
      window_dword++;
    end
  endtask

  task automatic release_drive();
    cpl_all_release_valid <= 1'b0;
    if (release_due.size() != 0 && release_due[0] <= cyc) begin
      int tag;
      void'(release_due.pop_front());
      tag = release_tag_q.pop_front();
      cpl_all_release_valid <= 1'b1;
      cpl_all_release.tag   <= cmd_tag_t'(tag);
      cpl_all_release.sqid  <= qid_t'(sqm[rec[tag].used].qid);
      tag_held[tag] = 1'b0;
      tags_held--;
    end
  endtask

  always @(posedge clk) begin
    cyc++;
    if (rst_n && !ctrl_all_clear) begin
      // sample what the design drove in the cycle that just ended
      if (fetch_rd_req_valid) begin
        if (!req_seen_prev || req_accepted_prev) begin
          req_first_cycle = cyc - 1;
        end
        if (rd_fetch_req_ready) begin
          check_request();
        end
      end else if (fetch_arb_fetched_valid) begin
        fail("fetched report without an accepted read");
      end
      req_seen_prev     = fetch_rd_req_valid;
      req_accepted_prev = fetch_rd_req_valid && rd_fetch_req_ready;
      if (!fetch_rd_rsp_ready) begin
        fail("the fetch unit stalled the R channel");
      end
      if (fetch_parse_sqe_valid) begin
        check_sqe();
      end
      if (parse_cpl_ctx_valid) begin
        check_ctx();
      end else if (parse_all_xfer_valid) begin
        fail("transfer context without a completion context");
      end
      if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready) begin
        check_ftl(int'(nvme_ftl_cmd.tag));
      end
      if (nvme_ftl_cmd_valid && measure_latency) begin
        int lat;
        lat = int'((cyc - 1) - rec[nvme_ftl_cmd.tag].beat_cycle) + int'(MUX_REGISTER_CYCLES);
        if (lat > max_ftl_latency) begin
          max_ftl_latency = lat;
        end
      end
      if (parse_dm_write_valid && dm_parse_write_ready) begin
        check_dm(int'(parse_dm_write));
      end
      if (parse_mbx_fwd_valid && mbx_parse_fwd_ready) begin
        check_fwd(int'(parse_mbx_fwd));
      end
      if (parse_cpl_err_valid && cpl_parse_err_ready) begin
        check_err(int'(parse_cpl_err.tag));
      end
      if (parse_fetch_done_valid) begin
        check_done(int'(parse_fetch_done));
      end
      if (parse_arb_charge_valid) begin
        check_charge();
      end
      if (fetch_ctrl_fatal) begin
        fatal_seen++;
      end
      if (window_due.size() != 0 && window_due[0] == cyc) begin
        logic [31:0] expect_data;
        void'(window_due.pop_front());
        expect_data = window_expect.pop_front();
        if (!parse_mbx_win_valid || parse_mbx_win_data != expect_data) begin
          fail($sformatf(
               "mailbox window returned %h valid %0d, expected %h",
               parse_mbx_win_data,
               parse_mbx_win_valid,
               expect_data
               ));
        end
      end else if (parse_mbx_win_valid) begin
        fail("mailbox window data without a request");
      end
      check_heads();

      // drive the next cycle
      if (host_writes) begin
        host_write();
      end
      admit_drive();
      host_return();
      window_drive();
      release_drive();
      rd_fetch_req_ready   <= !ctrl_all_quiesce && ($urandom_range(0, 99) < req_ready_percent);
      ftl_nvme_cmd_ready   <= ($urandom_range(0, 99) < ftl_ready_percent);
      mbx_parse_fwd_ready  <= ($urandom_range(0, 99) < fwd_ready_percent);
      cpl_parse_err_ready  <= ($urandom_range(0, 99) < err_ready_percent);
      dm_parse_write_ready <= ($urandom_range(0, 99) < dm_ready_percent);
    end else begin
      req_seen_prev     = 1'b0;
      req_accepted_prev = 1'b0;
    end
  end

  // PHASE CONTROL
  task automatic start_phase(string name);
    phase_name   = name;
    phase_errors = 0;
    first_reason = "";
  endtask

  task automatic end_phase();
    if (phase_errors == 0) begin
      $display("TEST PASS fetch_parse_%s_%s", phase_name, CONFIG_NAME);
    end else begin
      $display("TEST FAIL fetch_parse_%s_%s: %s (%0d errors)", phase_name, CONFIG_NAME,
               first_reason, phase_errors);
    end
  endtask

  function automatic bit all_consumed();
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      if (sqm[u].enabled && (host_backlog[u].size() != 0 || emitted_cnt[u] != written_cnt[u])) begin
        return 1'b0;
      end
    end
    return dut_quiet();
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (!all_consumed() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!all_consumed()) begin
      fail("traffic did not drain");
    end
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      if (sqm[u].enabled) begin
        if (int'(parse_cpl_sq_head[sqm[u].qid]) != int'(write_ptr[u])) begin
          fail($sformatf(
               "queue %0d head %0d, tail %0d after drain",
               sqm[u].qid,
               parse_cpl_sq_head[sqm[u].qid],
               write_ptr[u]
               ));
        end
        if (head_expect[u].size() != 0 || charge_expect[u].size() != 0) begin
          fail($sformatf("queue %0d has missing head updates or charges", sqm[u].qid));
        end
      end
    end
  endtask

  task automatic queue_sqe(int unsigned u, nvme_sqe_t s);
    host_backlog[u].push_back(s);
  endtask

  // DIRECTED ERROR TABLE
  typedef struct {
    nvme_sqe_t  sqe;
    int         kind;
    logic [7:0] sc;
  } case_t;

  task automatic run_error_table();
    case_t cases[$];
    case_t c;
    int    kind;
    logic [7:0] sc;
    longint length;
    int unsigned unit_count;
    longint unsigned page;

    page   = 64'h0000_0012_3456_7000;

    // pass cases
    c.sqe  = make_rw(OPC_READ, 1, 0, 7, page | 64'h200, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 2, 999, 0, page, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_FLUSH, 32'hFFFF_FFFF, 0, 0, 0, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h1_0000_0000, 4, page, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    // 1: PSDT
    c.sqe = make_rw(OPC_READ, 1, 0, 0, page, 0);
    c.sqe.psdt = 2'd1;
    c.kind = KIND_ERR;
    c.sc = SC_INVALID_FIELD;
    cases.push_back(c);
    c.sqe = make_rw(OPC_FLUSH, 3, 0, 0, 0, 0);
    c.sqe.psdt = 2'd2;
    c.kind = KIND_ERR;
    c.sc = SC_INVALID_FIELD;
    cases.push_back(c);
    // 2: namespace
    c.sqe  = make_rw(OPC_READ, 3, 0, 0, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_NAMESPACE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 0, 0, 0, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_NAMESPACE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 17, 0, 0, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_NAMESPACE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 32'hFFFF_FFFF, 0, 0, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_NAMESPACE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_FLUSH, 3, 0, 0, 0, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_NAMESPACE;
    cases.push_back(c);
    // 3: LBA range, including the 64-bit wrap and the split at bit 32
    c.sqe  = make_rw(OPC_READ, 1, 993, 7, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 1, 992, 7, page, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 64'hFFFF_FFFF_FFFF_FFFF, 1, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h1_0000_0000, 5, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h0_FFFF_FFFF, 5, page, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h0_FFFF_FFFF, 6, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h0_FFFF_FFF0, 8, page, 0);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 5, 64'h2_0000_0000, 0, page, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    c.sqe = make_rw(OPC_READ, 1, 2000, 0, page, 0);
    c.sqe.prp1[1:0] = 2'd1;
    c.kind = KIND_ERR;
    c.sc = SC_LBA_OUT_OF_RANGE;
    cases.push_back(c);
    // 4: MDTS, 2048 blocks of 512 and 256 of 4 KB are exactly 1 MB
    c.sqe  = make_rw(OPC_READ, 6, 0, 2047, page, page + 64'h1000);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 6, 0, 2048, page, page + 64'h1000);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_FIELD;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 2, 0, 256, page, page + 64'h1000);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_FIELD;
    cases.push_back(c);
    c.sqe = make_rw(OPC_WRITE, 2, 0, 255, page, page + 64'h1000);
    c.sqe.prp1[1:0] = 2'd2;
    c.kind = KIND_ERR;
    c.sc = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 6, 0, 4000, page | 64'h3, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_FIELD;
    cases.push_back(c);
    // 5: PRP offsets
    c.sqe  = make_rw(OPC_READ, 1, 0, 0, page | 64'h2, 0);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 1, 0, 0, page | 64'hE00, 64'h1234_5678_9ABC_DEF1);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 1, 0, 0, page | 64'hE04, page + 64'h1008);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_READ, 1, 0, 0, page | 64'hE04, page + 64'h1000);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 0, 15, page, page + 64'h1008);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 0, 16, page, page + 64'h1008);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 0, 16, page, page + 64'h1004);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 0, 8, page | 64'h004, page + 64'h1000);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe  = make_rw(OPC_WRITE, 1, 0, 8, page | 64'h004, page + 64'h1008);
    c.kind = KIND_ERR;
    c.sc   = SC_INVALID_PRP_OFFSET;
    cases.push_back(c);
    // Flush skips the data checks
    c.sqe  = make_rw(OPC_FLUSH, 1, 64'hFFFF_FFFF_FFFF_FFFF, 16'hFFFF, 64'h3, 64'h7);
    c.kind = KIND_FTL;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    // forwarded: other opcodes, fused commands, PSDT on another opcode
    c.sqe  = make_rw(8'h09, 1, 0, 0, page, 0);
    c.kind = KIND_FWD;
    c.sc   = SC_SUCCESS;
    cases.push_back(c);
    c.sqe = make_rw(OPC_READ, 1, 0, 0, page, 0);
    c.sqe.fuse = 2'd1;
    c.kind = KIND_FWD;
    c.sc = SC_SUCCESS;
    cases.push_back(c);
    c.sqe = make_rw(OPC_WRITE, 3, 0, 0, page | 64'h1, 0);
    c.sqe.fuse = 2'd2;
    c.sqe.psdt = 2'd1;
    c.kind = KIND_FWD;
    c.sc = SC_SUCCESS;
    cases.push_back(c);
    c.sqe = make_rw(8'h05, 1, 0, 0, page, 0);
    c.sqe.psdt = 2'd3;
    c.kind = KIND_FWD;
    c.sc = SC_SUCCESS;
    cases.push_back(c);

    foreach (cases[i]) begin
      classify(cases[i].sqe, 1, kind, sc, length, unit_count);
      if (kind != cases[i].kind || sc != cases[i].sc) begin
        fail($sformatf("reference model disagrees with directed case %0d", i));
      end
      queue_sqe(4, cases[i].sqe);
    end
    // admin commands that look like fast-path opcodes are forwarded
    for (int i = 0; i < 3; i++) begin
      queue_sqe(0, make_rw(8'(i), 1, 0, 0, page, 0));
    end
    admit_percent = 50;
    drain(20000);
    if (forwarded < 7 || errored < 20) begin
      fail($sformatf("only %0d forwards and %0d errors seen", forwarded, errored));
    end
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(int unsigned commands);
    for (int unsigned i = 0; i < commands; i++) begin
      int unsigned u;
      u = $urandom_range(0, NUM_USED - 1);
      if (u == 0) begin
        queue_sqe(u, random_admin_sqe());
      end else begin
        queue_sqe(u, random_io_sqe());
      end
    end
    drain(commands * 200);
  endtask

  // LIST PRIORITY AND ORDER
  // The first admission fills the held request slot, and the others queue behind it.
  task automatic run_priority();
    int expect_order[$];
    admit_percent     = 0;
    req_ready_percent = 0;
    latency_min       = 2;
    latency_max       = 10;
    expect_order      = '{1, 0, 5, 8, 2, 3, 6};
    foreach (expect_order[i]) begin
      if (expect_order[i] < int'(NUM_USED)) begin
        queue_sqe(expect_order[i], make_rw(OPC_READ, 1, 0, 0, 64'h0000_0050_0000_0000, 0));
      end
    end
    repeat (10) @(posedge clk);
    request_order.delete();
    record_order = 1'b1;
    admit_script = '{1, 2, 3, 5, 6, 0, 8};
    repeat (40) @(posedge clk);
    req_ready_percent = 100;
    drain(5000);
    record_order = 1'b0;
    if (request_order != expect_order) begin
      fail($sformatf("reads issued in order %p, expected %p", request_order, expect_order));
    end
  endtask

  // DELETE AND RECREATE
  // Both urgent queues come back as normal queues, so their fetch tags return to the shared pool.
  task automatic run_recreate();
    queue_cfg_t cfg;
    int         exhausted_before;
    for (int unsigned u = 5; u < NUM_USED; u += 3) begin
      cfg       = '0;
      cfg.op    = QOP_DELETE;
      cfg.is_cq = 1'b0;
      cfg.qid   = qid_t'(qid_of(u));
      broadcast(cfg);
      sqm[u].enabled = 1'b0;
      create_queue(u, 40 + u, 1'b0, 64'h0_0000_4000 + longint'(u * 16));
      reserved_fetch_tags--;
    end
    exhausted_before  = shared_tags_exhausted;
    admit_percent     = 90;
    req_ready_percent = 100;
    latency_min       = 20;
    latency_max       = 80;
    run_random(RANDOM_COMMANDS / 3);
    if (NUM_FETCH_TAGS < NUM_USED && shared_tags_exhausted == exhausted_before) begin
      fail("the returned fetch tags were never used by normal queues");
    end
  endtask

  // LATENCY
  task automatic run_latency();
    nvme_sqe_t s;
    admit_percent     = 0;
    req_ready_percent = 100;
    ftl_ready_percent = 100;
    beat_percent      = 100;
    latency_min       = 4;
    latency_max       = 4;
    error_per_mille   = 0;
    measure_latency   = 1'b1;
    max_ftl_latency   = 0;
    max_fetch_latency = 0;
    for (int i = 0; i < 8; i++) begin
      s = make_rw(OPC_READ, 1, 0, 0, 64'h0000_0040_0000_0100, 0);
      queue_sqe(1 + (i % (NUM_USED - 1)), s);
      repeat (4) @(posedge clk);
      admit_percent = 100;
      repeat (40) @(posedge clk);
      admit_percent = 0;
      repeat (20) @(posedge clk);
    end
    drain(5000);
    measure_latency = 1'b0;
    $display("MEASURE fetch_admit_to_read_%s %0d cycles (limit %0d)", CONFIG_NAME,
             max_fetch_latency, FETCH_LATENCY_LIMIT);
    $display("MEASURE fetch_last_beat_to_ftl_%s %0d cycles (limit %0d)", CONFIG_NAME,
             max_ftl_latency, FTL_LATENCY_LIMIT);
    if (max_fetch_latency == 0 || max_fetch_latency > int'(FETCH_LATENCY_LIMIT)) begin
      fail($sformatf("admit to read %0d cycles", max_fetch_latency));
    end
    if (max_ftl_latency == 0 || max_ftl_latency > int'(FTL_LATENCY_LIMIT)) begin
      fail($sformatf("last beat to FTL issue %0d cycles", max_ftl_latency));
    end
  endtask

  // CONTROLLER RESET UNDER TRAFFIC
  task automatic run_reset_drain();
    int unsigned waited;
    for (int unsigned i = 0; i < 600; i++) begin
      int unsigned u;
      u = $urandom_range(1, NUM_USED - 1);
      queue_sqe(u, random_io_sqe());
    end
    admit_percent = 80;
    latency_min   = 20;
    latency_max   = 200;
    repeat (800) @(posedge clk);

    @(posedge clk);
    ctrl_all_quiesce <= 1'b1;
    host_writes = 1'b0;
    waited = 0;
    while (!drain_quiet() && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!drain_quiet()) begin
      fail("reset drain did not retire every read and tag");
    end
    if (fetch_rd_req_valid && rd_fetch_req_ready) begin
      fail("read accepted during quiesce");
    end

    @(posedge clk);
    ctrl_all_clear <= 1'b1;
    @(posedge clk);
    ctrl_all_clear   <= 1'b0;
    ctrl_all_quiesce <= 1'b0;
    for (int t = 0; t < 64; t++) begin
      rd[t].active = 1'b0;
    end
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      sqm[u].enabled = 1'b0;
    end
    tags_reserved       = 0;
    tags_held           = 0;
    normal_reads_active = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_seen[q] = '0;
    end
    tag_ever_used = '0;
    repeat (2) @(posedge clk);
    if (fetch_rd_req_valid || fetch_parse_sqe_valid || nvme_ftl_cmd_valid || parse_mbx_fwd_valid
        || parse_cpl_err_valid || parse_dm_write_valid) begin
      fail("outputs still valid after clear");
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (parse_cpl_sq_head[q] != '0) begin
        fail("SQ head not cleared");
      end
    end

    create_all_queues();
    host_writes = 1'b1;
    latency_min = 2;
    latency_max = 30;
    for (int unsigned i = 0; i < 400; i++) begin
      int unsigned u;
      u = $urandom_range(0, NUM_USED - 1);
      queue_sqe(u, (u == 0) ? random_admin_sqe() : random_io_sqe());
    end
    drain(100000);
  endtask

  // MAIN
  initial begin
    // A falling edge at time zero starts every asynchronous reset.
    rst_n = 1'b0;
    for (int t = 0; t < NUM_CMD_TAGS; t++) begin
      tag_held[t] = 1'b0;
    end
    for (int t = 0; t < 64; t++) begin
      rd[t].active = 1'b0;
    end
    tags_reserved = 0;
    tags_held     = 0;
    tag_ever_used = '0;
    window_dword  = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_seen[q] = '0;
    end
    for (int unsigned u = 0; u < NUM_USED; u++) begin
      sqm[u].enabled = 1'b0;
    end
    load_namespaces();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    create_all_queues();

    start_phase("errors");
    run_error_table();
    end_phase();

    start_phase("random");
    admit_percent     = 60;
    req_ready_percent = 70;
    beat_percent      = 85;
    ftl_ready_percent = 60;
    fwd_ready_percent = 50;
    err_ready_percent = 50;
    dm_ready_percent  = 50;
    latency_min       = 2;
    latency_max       = 40;
    run_random(RANDOM_COMMANDS);
    if (sqe_back_to_back == 0 || interleaved_beats == 0) begin
      fail($sformatf(
           "no back-to-back SQEs (%0d) or interleaved beats (%0d)",
           sqe_back_to_back,
           interleaved_beats
           ));
    end
    if (NUM_FETCH_TAGS < NUM_USED && shared_tags_exhausted == 0) begin
      fail("normal queues never used every shared fetch tag");
    end
    if (wrap_fetches == 0 || page_limited_fetches == 0 || recycled_tags == 0) begin
      fail($sformatf(
           "coverage short: %0d ring-end and %0d page-end limited fetches, %0d reused tags",
           wrap_fetches,
           page_limited_fetches,
           recycled_tags
           ));
    end
    end_phase();

    start_phase("burst");
    admit_percent     = 100;
    req_ready_percent = 100;
    beat_percent      = 100;
    ftl_ready_percent = 100;
    fwd_ready_percent = 100;
    err_ready_percent = 100;
    dm_ready_percent  = 100;
    latency_min       = 2;
    latency_max       = 6;
    run_random(RANDOM_COMMANDS / 2);
    end_phase();

    start_phase("fetch_errors");
    admit_percent     = 60;
    req_ready_percent = 80;
    error_per_mille   = 150;
    latency_min       = 2;
    latency_max       = 30;
    run_random(RANDOM_COMMANDS / 3);
    error_per_mille = 0;
    if (fatal_seen != fatal_expected || fatal_expected == 0) begin
      fail($sformatf("%0d fatal pulses for %0d error beats", fatal_seen, fatal_expected));
    end
    end_phase();

    start_phase("reset_drain");
    run_reset_drain();
    end_phase();

    start_phase("priority");
    run_priority();
    end_phase();

    start_phase("recreate");
    run_recreate();
    end_phase();

    start_phase("latency");
    run_latency();
    end_phase();

    $display("MEASURE fetch_parse_%s ftl %0d forwarded %0d errors %0d back_to_back %0d",
             CONFIG_NAME, issued_ftl, forwarded, errored, sqe_back_to_back);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAIL fetch_parse_%s_%s: watchdog expired after %0d cycles", phase_name,
             CONFIG_NAME, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
