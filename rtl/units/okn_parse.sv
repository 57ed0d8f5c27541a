// Parse and dispatch: command table, fast-path checks, FTL issue, forwards and direct errors.
module okn_parse
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES     = 129,
    parameter int unsigned NUM_CMD_TAGS   = 1024,
    parameter int unsigned NUM_NAMESPACES = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ctrl_all_clear,
    input  logic                                ctrl_all_qcfg_valid,
    input  queue_cfg_t                          ctrl_all_qcfg,
    input  ns_entry_t      [NUM_NAMESPACES-1:0] mbx_parse_ns,
    input  logic                                fetch_parse_sqe_valid,
    input  fetched_sqe_t                        fetch_parse_sqe,
    output logic                                parse_fetch_done_valid,
    output fetch_tag_t                          parse_fetch_done,
    output qptr_t          [    NUM_QUEUES-1:0] parse_cpl_sq_head,
    output logic                                parse_arb_charge_valid,
    output charge_t                             parse_arb_charge,
    input  logic                                mbx_parse_win_valid,
    input  cmd_tag_t                            mbx_parse_win_tag,
    input  logic           [               3:0] mbx_parse_win_dword,
    output logic                                parse_mbx_win_valid,
    output logic           [              31:0] parse_mbx_win_data,
    output logic                                parse_all_xfer_valid,
    output xfer_dispatch_t                      parse_all_xfer,
    output logic                                parse_cpl_ctx_valid,
    output cpl_dispatch_t                       parse_cpl_ctx,
    output logic                                nvme_ftl_cmd_valid,
    input  logic                                ftl_nvme_cmd_ready,
    output ftl_cmd_t                            nvme_ftl_cmd,
    output logic                                parse_mbx_fwd_valid,
    input  logic                                mbx_parse_fwd_ready,
    output cmd_tag_t                            parse_mbx_fwd,
    output logic                                parse_cpl_err_valid,
    input  logic                                cpl_parse_err_ready,
    output tag_status_t                         parse_cpl_err,
    output logic                                parse_dm_write_valid,
    input  logic                                dm_parse_write_ready,
    output cmd_tag_t                            parse_dm_write
);

  localparam int unsigned QIDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned TIDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned NSIDX_W = (NUM_NAMESPACES > 1) ? $clog2(NUM_NAMESPACES) : 1;
  localparam int unsigned NLB_W = 16;
  localparam int unsigned COUNT_W = NLB_W + 1;
  localparam int unsigned LBA_HALF_W = 32;
  localparam int unsigned SIZE_HI_W = 16;
  localparam int unsigned LAST_BYTE_W = XFER_W + 1;
  localparam int unsigned DWORD_W = 32;
  localparam int unsigned SECTOR_SHIFT = 9;
  localparam int unsigned BLOCK_4K_SHIFT = 12;
  localparam int unsigned UNITS_4K_SHIFT = BLOCK_4K_SHIFT - SECTOR_SHIFT;
  localparam logic [NLB_W-1:0] MDTS_BLOCKS_512 = NLB_W'(MDTS_BYTES >> SECTOR_SHIFT);
  localparam logic [NLB_W-1:0] MDTS_BLOCKS_4K = NLB_W'(MDTS_BYTES >> BLOCK_4K_SHIFT);

  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [TIDX_W-1:0] tidx_t;
  typedef logic [NSIDX_W-1:0] nsidx_t;
  typedef logic [NLB_W-1:0] nlb_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    ERR_INVALID_FIELD = 2'd0,
    ERR_INVALID_NS    = 2'd1,
    ERR_LBA_RANGE     = 2'd2,
    ERR_PRP_OFFSET    = 2'd3
  } parse_err_e;

  typedef struct packed {
    cmd_tag_t   tag;
    parse_err_e code;
  } err_entry_t;

  // Fields every stage carries until dispatch.
  typedef struct packed {
    logic        drop;        // fetch error or reset drain
    qid_t        qid;
    qptr_t       sq_index;
    cmd_tag_t    tag;
    fetch_tag_t  fetch_tag;
    logic        last;
    logic        fast;
    logic        read;
    logic        write;
    logic        flush;
    logic        psdt_error;
    logic [7:0]  opcode;
    logic [31:0] nsid;
    logic [63:0] slba;
    nlb_t        nlb;
    logic [63:0] prp1;
    logic [63:0] prp2;
    logic [15:0] cid;
  } carry_t;

  // PER-QUEUE CONFIGURATION
  qptr_t                                  sq_size_q         [NUM_QUEUES];
  qid_t                                   sq_cqid_q         [NUM_QUEUES];
  group_t                                 sq_group_q        [NUM_QUEUES];
  vec_t                                   cq_vector_q       [NUM_QUEUES];
  qptr_t  [               NUM_QUEUES-1:0] sq_head_q;
  logic                                   cfg_create;
  qidx_t                                  cfg_idx;
  logic   [PAGE_NUM_W+$bits(sq_prio_e):0] cfg_fields_unused;

  assign cfg_create = ctrl_all_qcfg_valid && (ctrl_all_qcfg.op == QOP_CREATE);
  assign cfg_idx = qidx_t'(ctrl_all_qcfg.qid);
  assign cfg_fields_unused = {ctrl_all_qcfg.base_page, ctrl_all_qcfg.prio, ctrl_all_qcfg.ien};

  // INPUT AND COMMAND TABLE
  nvme_sqe_t                    in_sqe;
  logic                         in_keep;
  logic                         in_read;
  logic                         in_write;
  logic                         in_flush;
  carry_t                       in_carry;
  logic                         in_ns_in_range;
  logic                         in_ns_all;
  logic      [AXI_DATA_W*2-1:0] table_rd_data;

  assign in_sqe = fetch_parse_sqe.sqe;
  assign in_keep = fetch_parse_sqe_valid && !fetch_parse_sqe.error && !fetch_parse_sqe.discard;
  assign in_read = (in_sqe.opcode == OPC_READ);
  assign in_write = (in_sqe.opcode == OPC_WRITE);
  assign in_flush = (in_sqe.opcode == OPC_FLUSH);
  assign in_ns_in_range = (in_sqe.nsid != '0) && (in_sqe.nsid <= 32'(NUM_NAMESPACES));
  assign in_ns_all = (in_sqe.nsid == NSID_ALL);

  always_comb begin
    in_carry = '0;
    in_carry.drop = fetch_parse_sqe.error || fetch_parse_sqe.discard;
    in_carry.qid = fetch_parse_sqe.qid;
    in_carry.sq_index = fetch_parse_sqe.sq_index;
    in_carry.tag = fetch_parse_sqe.tag;
    in_carry.fetch_tag = fetch_parse_sqe.fetch_tag;
    in_carry.last = fetch_parse_sqe.last;
    in_carry.fast       = (fetch_parse_sqe.qid != '0) && (in_read || in_write || in_flush)
        && (in_sqe.fuse == '0);
    in_carry.read = in_read;
    in_carry.write = in_write;
    in_carry.flush = in_flush;
    in_carry.psdt_error = (in_sqe.psdt != '0);
    in_carry.opcode = in_sqe.opcode;
    in_carry.nsid = in_sqe.nsid;
    in_carry.slba = {in_sqe.cdw11, in_sqe.cdw10};
    in_carry.nlb = in_sqe.cdw12[NLB_W-1:0];
    in_carry.prp1 = in_sqe.prp1;
    in_carry.prp2 = in_sqe.prp2;
    in_carry.cid = in_sqe.cid;
  end

  // Entries that parse drops are not written, so the table only holds tags that were handed out.
  okn_ram_1r1w #(
      .WIDTH(AXI_DATA_W * 2),
      .DEPTH(NUM_CMD_TAGS)
  ) u_cmd_table (
      .clk    (clk),
      .wr_en  (in_keep),
      .wr_addr(tidx_t'(fetch_parse_sqe.tag)),
      .wr_data(in_sqe),
      .rd_en  (mbx_parse_win_valid),
      .rd_addr(tidx_t'(mbx_parse_win_tag)),
      .rd_data(table_rd_data)
  );

  // STAGE 1: NAMESPACE, LOW LBA HALF, LENGTH
  logic                                             valid_s1;
  carry_t                                           carry_s1;
  logic                                             ns_in_range_s1;
  logic                                             ns_all_s1;
  nsidx_t                                           ns_idx_s1;
  ns_entry_t                                        ns_s1;
  logic      [NUM_NAMESPACES*$bits(ns_entry_t)-1:0] ns_flat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= fetch_parse_sqe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_parse_sqe_valid) begin
      carry_s1       <= in_carry;
      ns_in_range_s1 <= in_ns_in_range;
      ns_all_s1      <= in_ns_all;
      ns_idx_s1      <= nsidx_t'(in_sqe.nsid[NSIDX_W-1:0] - 1'b1);
    end
  end

  assign ns_flat = mbx_parse_ns;
  assign ns_s1   = ns_flat[ns_idx_s1*$bits(ns_entry_t)+:$bits(ns_entry_t)];

  logic                  valid_s2;
  carry_t                carry_s2;
  logic                  ns_ok_s2;
  logic                  lba_4k_s2;
  logic   [        47:0] size_lba_s2;
  logic   [LBA_HALF_W:0] lba_low_s2;
  count_t                count_s2;
  logic                  mdts_error_s2;
  logic   [  XFER_W-1:0] len_minus1_s2;
  qptr_t                 sq_size_s2;
  qid_t                  cqid_s2;
  group_t                group_s2;
  qidx_t                 idx_s1;

  assign idx_s1 = qidx_t'(carry_s1.qid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      carry_s2 <= carry_s1;
      ns_ok_s2 <= (ns_in_range_s1 && ns_s1.active) || (carry_s1.flush && ns_all_s1);
      lba_4k_s2 <= ns_s1.lba_4k;
      size_lba_s2 <= ns_s1.size_lba;
      lba_low_s2 <= {1'b0, carry_s1.slba[LBA_HALF_W-1:0]} + (LBA_HALF_W + 1)'(carry_s1.nlb);
      count_s2 <= count_t'(carry_s1.nlb) + 1'b1;
      mdts_error_s2 <= ns_s1.lba_4k ? (carry_s1.nlb >= MDTS_BLOCKS_4K) :
          (carry_s1.nlb >= MDTS_BLOCKS_512);
      len_minus1_s2 <= ns_s1.lba_4k ?
          XFER_W'({carry_s1.nlb, {BLOCK_4K_SHIFT{1'b1}}}) :
          XFER_W'({carry_s1.nlb, {SECTOR_SHIFT{1'b1}}});
      sq_size_s2 <= sq_size_q[idx_s1];
      cqid_s2 <= sq_cqid_q[idx_s1];
      group_s2 <= sq_group_q[idx_s1];
    end
  end

  // STAGE 2: HIGH LBA HALF, LOW COMPARE, PAGE COUNT
  logic                                   valid_s3;
  carry_t                                 carry_s3;
  logic                                   ns_ok_s3;
  logic                                   mdts_error_s3;
  logic      [              LBA_HALF_W:0] lba_high_s3;
  logic                                   lba_low_ge_s3;
  logic      [             SIZE_HI_W-1:0] size_hi_s3;
  logic      [LAST_BYTE_W-PAGE_SHIFT-1:0] pages_minus1_s3;
  logic      [           LAST_BYTE_W-1:0] last_byte;
  xfer_len_t                              length_s3;
  units_t                                 units_s3;
  awid_t                                  awid_s3;
  group_t                                 group_s3;
  qid_t                                   cqid_s3;
  qptr_t                                  head_next_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  assign last_byte = LAST_BYTE_W'(carry_s2.prp1[PAGE_SHIFT-1:0]) + LAST_BYTE_W'(len_minus1_s2);

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      carry_s3 <= carry_s2;
      ns_ok_s3 <= ns_ok_s2;
      mdts_error_s3 <= mdts_error_s2;
      lba_high_s3   <= {1'b0, carry_s2.slba[63:LBA_HALF_W]}
          + (LBA_HALF_W + 1)'(lba_low_s2[LBA_HALF_W]);
      lba_low_ge_s3 <= (lba_low_s2[LBA_HALF_W-1:0] >= size_lba_s2[LBA_HALF_W-1:0]);
      size_hi_s3 <= size_lba_s2[47:LBA_HALF_W];
      pages_minus1_s3 <= last_byte[LAST_BYTE_W-1:PAGE_SHIFT];
      length_s3     <= lba_4k_s2 ? xfer_len_t'({count_s2, BLOCK_4K_SHIFT'(0)}) :
          xfer_len_t'({count_s2, SECTOR_SHIFT'(0)});
      units_s3 <= lba_4k_s2 ? units_t'({count_s2, UNITS_4K_SHIFT'(0)}) : units_t'(count_s2);
      awid_s3 <= awid_t'(cq_vector_q[qidx_t'(cqid_s2)]);
      group_s3 <= group_s2;
      cqid_s3 <= cqid_s2;
      head_next_s3 <= (carry_s2.sq_index == sq_size_s2) ? '0 : carry_s2.sq_index + 1'b1;
    end
  end

  // STAGE 3: HIGH COMPARE, PRP OFFSETS, STATUS
  logic                             range_error;
  logic       [QPTR_W+PAGE_SHIFT:0] carry_fields_unused;
  logic                             prp_error;
  logic                             data_cmd;
  logic                             any_error;
  parse_err_e                       error_code;
  logic                             pass;

  assign range_error = (lba_high_s3[LBA_HALF_W:SIZE_HI_W] != '0)
      || (lba_high_s3[SIZE_HI_W-1:0] > size_hi_s3)
      || ((lba_high_s3[SIZE_HI_W-1:0] == size_hi_s3) && lba_low_ge_s3);
  assign carry_fields_unused = {carry_s3.sq_index, carry_s3.flush, last_byte[PAGE_SHIFT-1:0]};
  assign prp_error = (carry_s3.prp1[1:0] != '0)
      || ((pages_minus1_s3 == 1) && (carry_s3.prp2[PAGE_SHIFT-1:0] != '0))
      || ((pages_minus1_s3 > 1) && (carry_s3.prp2[2:0] != '0));
  assign data_cmd = carry_s3.read || carry_s3.write;

  always_comb begin
    any_error  = 1'b1;
    error_code = ERR_INVALID_FIELD;
    if (carry_s3.psdt_error) begin
      error_code = ERR_INVALID_FIELD;
    end else if (!ns_ok_s3) begin
      error_code = ERR_INVALID_NS;
    end else if (data_cmd && range_error) begin
      error_code = ERR_LBA_RANGE;
    end else if (data_cmd && mdts_error_s3) begin
      error_code = ERR_INVALID_FIELD;
    end else if (data_cmd && prp_error) begin
      error_code = ERR_PRP_OFFSET;
    end else begin
      any_error = 1'b0;
    end
  end

  assign pass = carry_s3.fast && !any_error;

  // STAGE 4: DISPATCH
  logic           keep_s3;
  logic           ctx_valid_s4;
  cpl_dispatch_t  ctx_s4;
  logic           xfer_valid_s4;
  xfer_dispatch_t xfer_s4;
  logic           charge_valid_s4;
  charge_t        charge_s4;
  logic           done_valid_s4;
  fetch_tag_t     done_s4;
  logic           ftl_push_s4;
  ftl_cmd_t       ftl_cmd_s4;
  logic           fwd_push_s4;
  logic           err_push_s4;
  err_entry_t     err_s4;
  logic           dm_push_s4;
  cmd_tag_t       tag_s4;

  assign keep_s3 = valid_s3 && !carry_s3.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_s4    <= 1'b0;
      xfer_valid_s4   <= 1'b0;
      charge_valid_s4 <= 1'b0;
      done_valid_s4   <= 1'b0;
      ftl_push_s4     <= 1'b0;
      fwd_push_s4     <= 1'b0;
      err_push_s4     <= 1'b0;
      dm_push_s4      <= 1'b0;
    end else if (ctrl_all_clear) begin
      ctx_valid_s4    <= 1'b0;
      xfer_valid_s4   <= 1'b0;
      charge_valid_s4 <= 1'b0;
      done_valid_s4   <= 1'b0;
      ftl_push_s4     <= 1'b0;
      fwd_push_s4     <= 1'b0;
      err_push_s4     <= 1'b0;
      dm_push_s4      <= 1'b0;
    end else begin
      ctx_valid_s4    <= keep_s3;
      xfer_valid_s4   <= keep_s3 && pass && data_cmd;
      charge_valid_s4 <= valid_s3 && (carry_s3.qid != '0);
      done_valid_s4   <= valid_s3 && carry_s3.last;
      ftl_push_s4     <= keep_s3 && pass;
      fwd_push_s4     <= keep_s3 && !carry_s3.fast;
      err_push_s4     <= keep_s3 && carry_s3.fast && any_error;
      dm_push_s4      <= keep_s3 && pass && carry_s3.write;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      ctx_s4.tag                  <= carry_s3.tag;
      ctx_s4.ctx.sqid             <= carry_s3.qid;
      ctx_s4.ctx.cqid             <= cqid_s3;
      ctx_s4.ctx.cid              <= carry_s3.cid;
      ctx_s4.ctx.data_done_preset <= !(pass && data_cmd);
      xfer_s4.tag                 <= carry_s3.tag;
      xfer_s4.xfer.dir            <= carry_s3.read ? DIR_TO_HOST : DIR_TO_DEV;
      xfer_s4.xfer.length         <= length_s3;
      xfer_s4.xfer.prp1           <= carry_s3.prp1;
      xfer_s4.xfer.prp2           <= carry_s3.prp2;
      xfer_s4.xfer.awid           <= awid_s3;
      xfer_s4.xfer.group          <= group_s3;
      charge_s4.qid               <= carry_s3.qid;
      charge_s4.length_units      <= (pass && data_cmd && !carry_s3.drop) ? units_s3 : '0;
      done_s4                     <= carry_s3.fetch_tag;
      ftl_cmd_s4.tag              <= carry_s3.tag;
      ftl_cmd_s4.opcode           <= carry_s3.opcode;
      ftl_cmd_s4.nsid             <= carry_s3.nsid;
      ftl_cmd_s4.slba             <= carry_s3.slba;
      ftl_cmd_s4.nlb              <= carry_s3.nlb;
      err_s4.tag                  <= carry_s3.tag;
      err_s4.code                 <= error_code;
      tag_s4                      <= carry_s3.tag;
    end
  end

  assign parse_cpl_ctx_valid    = ctx_valid_s4;
  assign parse_cpl_ctx          = ctx_s4;
  assign parse_all_xfer_valid   = xfer_valid_s4;
  assign parse_all_xfer         = xfer_s4;
  assign parse_arb_charge_valid = charge_valid_s4;
  assign parse_arb_charge       = charge_s4;
  assign parse_fetch_done_valid = done_valid_s4;
  assign parse_fetch_done       = done_s4;

  // QUEUE CONFIGURATION AND SQ HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sq_size_q[q]   <= '0;
        sq_cqid_q[q]   <= '0;
        sq_group_q[q]  <= '0;
        cq_vector_q[q] <= '0;
      end
      sq_head_q <= '0;
    end else if (ctrl_all_clear) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sq_size_q[q]   <= '0;
        sq_cqid_q[q]   <= '0;
        sq_group_q[q]  <= '0;
        cq_vector_q[q] <= '0;
      end
      sq_head_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cfg_create && (cfg_idx == QIDX_W'(q))) begin
          if (ctrl_all_qcfg.is_cq) begin
            cq_vector_q[q] <= ctrl_all_qcfg.vector;
          end else begin
            sq_size_q[q]  <= ctrl_all_qcfg.size;
            sq_cqid_q[q]  <= ctrl_all_qcfg.cqid;
            sq_group_q[q] <= ctrl_all_qcfg.group;
            sq_head_q[q]  <= '0;
          end
        end else if (valid_s3 && (qidx_t'(carry_s3.qid) == QIDX_W'(q))) begin
          sq_head_q[q] <= head_next_s3;
        end
      end
    end
  end

  assign parse_cpl_sq_head = sq_head_q;

  // DISPATCH QUEUES
  // Every tag is in at most one queue, so none of them can fill. The push_ready outputs are read
  // only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    ftl_push_ready;
  logic                                    fwd_push_ready;
  logic                                    err_push_ready;
  logic                                    dm_push_ready;
  logic       [$clog2(NUM_CMD_TAGS+3)-1:0] fwd_count;
  logic       [$clog2(NUM_CMD_TAGS+3)-1:0] err_count;
  logic       [$clog2(NUM_CMD_TAGS+3)-1:0] dm_count;
  /* verilator lint_on UNUSEDSIGNAL */
  err_entry_t                              err_pop;

  okn_parse_ftl_queue #(
      .DEPTH(NUM_CMD_TAGS)
  ) u_ftl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(ftl_push_s4),
      .push_ready(ftl_push_ready),
      .push_data (ftl_cmd_s4),
      .pop_valid (nvme_ftl_cmd_valid),
      .pop_ready (ftl_nvme_cmd_ready),
      .pop_data  (nvme_ftl_cmd)
  );

  okn_fifo_ram #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_fwd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(fwd_push_s4),
      .push_ready(fwd_push_ready),
      .push_data (tag_s4),
      .pop_valid (parse_mbx_fwd_valid),
      .pop_ready (mbx_parse_fwd_ready),
      .pop_data  (parse_mbx_fwd),
      .count     (fwd_count)
  );

  okn_fifo_ram #(
      .WIDTH($bits(err_entry_t)),
      .DEPTH(NUM_CMD_TAGS)
  ) u_err_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(err_push_s4),
      .push_ready(err_push_ready),
      .push_data (err_s4),
      .pop_valid (parse_cpl_err_valid),
      .pop_ready (cpl_parse_err_ready),
      .pop_data  (err_pop),
      .count     (err_count)
  );

  okn_fifo_ram #(
      .WIDTH(CMD_TAG_W),
      .DEPTH(NUM_CMD_TAGS)
  ) u_dm_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(dm_push_s4),
      .push_ready(dm_push_ready),
      .push_data (tag_s4),
      .pop_valid (parse_dm_write_valid),
      .pop_ready (dm_parse_write_ready),
      .pop_data  (parse_dm_write),
      .count     (dm_count)
  );

  // ERROR STATUS
  always_comb begin
    parse_cpl_err            = '0;
    parse_cpl_err.tag        = err_pop.tag;
    parse_cpl_err.status.dnr = 1'b1;
    parse_cpl_err.status.sct = SCT_GENERIC;
    unique case (err_pop.code)
      ERR_INVALID_FIELD: parse_cpl_err.status.sc = SC_INVALID_FIELD;
      ERR_INVALID_NS:    parse_cpl_err.status.sc = SC_INVALID_NAMESPACE;
      ERR_LBA_RANGE:     parse_cpl_err.status.sc = SC_LBA_OUT_OF_RANGE;
      default:           parse_cpl_err.status.sc = SC_INVALID_PRP_OFFSET;
    endcase
  end

  // MAILBOX WINDOW
  logic               win_valid_s1;
  logic [        3:0] win_dword_s1;
  logic               win_valid_s2;
  logic [DWORD_W-1:0] win_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s1 <= 1'b0;
      win_valid_s2 <= 1'b0;
    end else begin
      win_valid_s1 <= mbx_parse_win_valid;
      win_valid_s2 <= win_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (mbx_parse_win_valid) begin
      win_dword_s1 <= mbx_parse_win_dword;
    end
    if (win_valid_s1) begin
      win_data_s2 <= table_rd_data[win_dword_s1*DWORD_W+:DWORD_W];
    end
  end

  assign parse_mbx_win_valid = win_valid_s2;
  assign parse_mbx_win_data  = win_data_s2;

endmodule
