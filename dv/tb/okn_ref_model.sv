// Transaction-level reference model of queues, commands and completions.
module okn_ref_model
  import okn_pkg::*;
#(
    parameter int NUM_Q = MAX_IO_QUEUES + 1
);

  // TASKS CALLED BY THE BUS-FUNCTIONAL MODELS
  //   ref_reset                                  rst_n asserted
  //   ref_admin_enabled(sq_entries, cq_entries)  CSTS.RDY set after CC.EN
  //   ref_ctrl_reset                             CSTS.RDY cleared after CC.EN cleared
  //   ref_namespace(nsid, active, lba_4k, blocks)
  //   ref_cq_created(qid, entries)
  //   ref_sq_created(qid, entries, cqid)
  //   ref_sq_deleted(qid), ref_cq_deleted(qid)
  //   ref_submit(qid, sq_index, sqe)              SQE written to host memory
  //   ref_sq_doorbell(qid, value)                BAR0 write accepted
  //   ref_cq_doorbell(qid, value)                BAR0 write accepted
  //   ref_data_error(qid, cid, kind)             error injected on the command's data
  //   ref_expect_error(qid, cid, status)         status decided by the test
  //   ref_fw_cpl(qid, cid, status, dw0)          firmware posted a completion, qid -1 if unknown
  //   ref_cqe_seen(cqid, slot, cqe)              CQE landed in host memory
  //   ref_final_check                            end of test, prints the summary
  //   ref_error_count()                          mismatches so far
  //   ref_sq_open(qid)                           rung commands of an SQ without a CQE

  localparam int MAX_SHOWN = 50;

  localparam int DATA_ERR_HOST_READ = 1;  // Write data read from the host failed
  localparam int DATA_ERR_HOST_WRITE = 2;  // Read data written to the host failed
  localparam int DATA_ERR_PRP_LIST = 3;  // PRP list read failed

  localparam logic [14:0] STATUS_MASK_FULL = 15'h7FFF;
  localparam logic [14:0] STATUS_MASK_CODE = 15'h07FF;  // SCT and SC only

  typedef enum int {
    CMD_WRITTEN,
    CMD_RUNG
  } cmd_state_e;

  typedef struct {
    int sqid;
    int cid;
    int sq_index;
    longint unsigned position;  // entries rung on the SQ before this one
    nvme_sqe_t sqe;
    bit forwarded;
    cmd_state_e state;
    logic [14:0] status;
    logic [14:0] mask;
    bit either;  // success also accepted
    bit status_known;
    logic [31:0] dw0;
    bit dw0_known;
    time submit_time;
  } cmd_t;

  typedef struct {
    logic [14:0] status;
    logic [31:0] dw0;
  } fw_cpl_t;

  // a forwarded command's CQE that arrived before firmware reported its status
  typedef struct {
    int sqid;
    int cid;
    logic [14:0] status;
    logic [31:0] dw0;
    string where;
  } awaiting_t;

  // QUEUES
  bit sq_on[NUM_Q];
  int sq_entries[NUM_Q];
  int sq_cqid[NUM_Q];
  int sq_tail[NUM_Q];
  int sq_last_sqhd[NUM_Q];
  int sq_slot_cid[NUM_Q][int];
  longint unsigned sq_rung_count[NUM_Q];
  longint unsigned sq_passed_count[NUM_Q];

  bit cq_on[NUM_Q];
  int cq_entries[NUM_Q];
  int cq_tail[NUM_Q];
  bit cq_phase[NUM_Q];
  int cq_head[NUM_Q];

  // NAMESPACES, index NSID minus one
  bit ns_active[MAX_NAMESPACES];
  bit ns_lba_4k[MAX_NAMESPACES];
  longint unsigned ns_blocks[MAX_NAMESPACES];

  // COMMANDS, keyed by sqid and cid
  cmd_t cmds[int];
  bit recently_done[int];
  fw_cpl_t fw_by_key[int];
  fw_cpl_t fw_by_cid[int][$];
  awaiting_t awaiting[$];

  // COUNTS
  int errors;
  string mismatch_log[$];  // the first MAX_SHOWN mismatches
  int submitted;
  int rung;
  int completed;
  int forwarded;
  int dropped;
  int unchecked;
  int status_count[int];

  // HELPERS
  function automatic int key_of(int sqid, int cid);
    return (sqid << 16) | (cid & 32'hFFFF);
  endfunction

  function automatic int ring_distance(int from_index, int to_index, int entries);
    return (to_index - from_index + 2 * entries) % entries;
  endfunction

  function automatic logic [14:0] generic_error(logic [7:0] code);
    nvme_status_t status;
    status = '0;
    status.dnr = 1'b1;
    status.sct = SCT_GENERIC;
    status.sc = code;
    return status;
  endfunction

  function automatic string describe(cmd_t cmd);
    return $sformatf(
        "sq %0d cid %0d index %0d opcode %02h nsid %0h slba 0x%0h nlb %0d psdt %0d fuse %0d prp1 0x%0h prp2 0x%0h",
        cmd.sqid,
        cmd.cid,
        cmd.sq_index,
        cmd.sqe.opcode,
        cmd.sqe.nsid,
        {
          cmd.sqe.cdw11, cmd.sqe.cdw10
        },
        cmd.sqe.cdw12[15:0],
        cmd.sqe.psdt,
        cmd.sqe.fuse,
        cmd.sqe.prp1,
        cmd.sqe.prp2
    );
  endfunction

  function automatic void mismatch(string message);
    errors++;
    if (errors <= MAX_SHOWN) begin
      mismatch_log.push_back(message);
      $display("REF MISMATCH [%0t] %s", $time, message);
    end
    if (errors == MAX_SHOWN) $display("REF MISMATCH further mismatches are counted only");
  endfunction

  // STATUS PREDICTED FROM THE SQE, in the order of the fast-path checks
  // The SQE and queue numbers are passed whole, and only the fields a check needs are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [14:0] predict_status(nvme_sqe_t sqe);
    bit has_data;
    bit ns_known;
    ns_idx_t ns_index;
    logic [64:0] last_block;
    longint unsigned bytes;
    longint unsigned pages;

    has_data = sqe.opcode == OPC_READ || sqe.opcode == OPC_WRITE;
    ns_index = ns_idx_t'(sqe.nsid - 32'd1);
    ns_known = sqe.nsid >= 1 && sqe.nsid <= MAX_NAMESPACES && ns_active[ns_index];

    if (sqe.psdt != 2'b00) return generic_error(SC_INVALID_FIELD);
    if (!ns_known && !(sqe.opcode == OPC_FLUSH && sqe.nsid == NSID_ALL))
      return generic_error(SC_INVALID_NAMESPACE);
    if (!has_data) return STATUS_SUCCESS;

    last_block = 65'({sqe.cdw11, sqe.cdw10}) + 65'(sqe.cdw12[15:0]) + 65'd1;
    if (last_block > 65'(ns_blocks[ns_index])) return generic_error(SC_LBA_OUT_OF_RANGE);

    bytes = (longint'(sqe.cdw12[15:0]) + 1) * (ns_lba_4k[ns_index] ? 4096 : 512);
    if (bytes > longint'(MDTS_BYTES)) return generic_error(SC_INVALID_FIELD);

    pages = ((sqe.prp1 & 64'hFFF) + bytes + longint'(PAGE_BYTES) - 1) / longint'(PAGE_BYTES);
    if (sqe.prp1[1:0] != 2'b00) return generic_error(SC_INVALID_PRP_OFFSET);
    if (pages == 2 && sqe.prp2[11:0] != 12'h000) return generic_error(SC_INVALID_PRP_OFFSET);
    if (pages > 2 && sqe.prp2[2:0] != 3'b000) return generic_error(SC_INVALID_PRP_OFFSET);
    return STATUS_SUCCESS;
  endfunction

  function automatic bit is_fast_path(int sqid, nvme_sqe_t sqe);
    return sqid != 0 && sqe.fuse == 2'b00 &&
        (sqe.opcode == OPC_READ || sqe.opcode == OPC_WRITE || sqe.opcode == OPC_FLUSH);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // RESET AND ENABLE
  function automatic void forget_commands();
    foreach (cmds[key]) begin
      if (cmds[key].state == CMD_RUNG) dropped++;
    end
    cmds.delete();
    recently_done.delete();
    fw_by_key.delete();
    fw_by_cid.delete();
    awaiting.delete();
  endfunction

  // Queue numbers are plain ints, so only their low bits index the tables.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void clear_queue(int qid);
    sq_on[qid] = 1'b0;
    cq_on[qid] = 1'b0;
    sq_slot_cid[qid].delete();
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic ref_reset();
    forget_commands();
    task_live.delete();
    task_declared.delete();
    for (int q = 0; q < NUM_Q; q++) clear_queue(q);
    for (int n = 0; n < MAX_NAMESPACES; n++) begin
      ns_active[n] = 1'b0;
      ns_lba_4k[n] = 1'b0;
      ns_blocks[n] = 0;
    end
  endtask

  task automatic ref_admin_enabled(input int sq_entries_in, input int cq_entries_in);
    ref_cq_created(0, cq_entries_in);
    ref_sq_created(0, sq_entries_in, 0);
  endtask

  // Commands still outstanding are dropped, as the controller reset drops them.
  task automatic ref_ctrl_reset();
    forget_commands();
    for (int q = 0; q < NUM_Q; q++) clear_queue(q);
  endtask

  // CONFIGURATION
  task automatic ref_namespace(input int nsid, input bit active, input bit lba_4k,
                               input longint unsigned blocks);
    if (nsid < 1 || nsid > MAX_NAMESPACES) begin
      mismatch($sformatf("namespace %0d configured, only 1 to %0d exist", nsid, MAX_NAMESPACES));
      return;
    end
    ns_active[nsid-1] = active;
    ns_lba_4k[nsid-1] = lba_4k;
    ns_blocks[nsid-1] = blocks;
  endtask

  task automatic ref_cq_created(input int qid, input int entries);
    if (qid < 0 || qid >= NUM_Q || entries < 2) begin
      mismatch($sformatf("CQ %0d created with %0d entries", qid, entries));
      return;
    end
    cq_on[qid] = 1'b1;
    cq_entries[qid] = entries;
    cq_tail[qid] = 0;
    cq_phase[qid] = 1'b1;
    cq_head[qid] = 0;
  endtask

  task automatic ref_sq_created(input int qid, input int entries, input int cqid);
    if (qid < 0 || qid >= NUM_Q || entries < 2 || cqid < 0 || cqid >= NUM_Q || !cq_on[cqid]) begin
      mismatch($sformatf("SQ %0d created with %0d entries on CQ %0d", qid, entries, cqid));
      return;
    end
    sq_on[qid] = 1'b1;
    sq_entries[qid] = entries;
    sq_cqid[qid] = cqid;
    sq_tail[qid] = 0;
    sq_last_sqhd[qid] = 0;
    sq_slot_cid[qid].delete();
    sq_rung_count[qid]   = 0;
    sq_passed_count[qid] = 0;
  endtask

  // Entries rung but never admitted go with the queue.
  task automatic ref_sq_deleted(input int qid);
    int gone[$];
    foreach (cmds[key]) begin
      if (cmds[key].sqid == qid) begin
        if (cmds[key].state == CMD_RUNG) dropped++;
        gone.push_back(key);
      end
    end
    foreach (gone[i]) cmds.delete(gone[i]);
    sq_on[qid] = 1'b0;
    sq_slot_cid[qid].delete();
  endtask

  task automatic ref_cq_deleted(input int qid);
    for (int q = 0; q < NUM_Q; q++) begin
      if (sq_on[q] && sq_cqid[q] == qid)
        mismatch($sformatf("CQ %0d deleted while SQ %0d still names it", qid, q));
    end
    cq_on[qid] = 1'b0;
  endtask

  // SUBMISSION
  task automatic ref_submit(input int qid, input int sq_index, input logic [511:0] sqe_bits);
    cmd_t cmd;
    int   key;

    cmd.sqe = nvme_sqe_t'(sqe_bits);
    cmd.sqid = qid;
    cmd.cid = int'(cmd.sqe.cid);
    cmd.sq_index = sq_index;
    cmd.state = CMD_WRITTEN;
    cmd.forwarded = !is_fast_path(qid, cmd.sqe);
    cmd.either = 1'b0;
    cmd.dw0 = '0;
    cmd.dw0_known = !cmd.forwarded;
    cmd.submit_time = $time;
    if (cmd.forwarded) begin
      cmd.status = STATUS_SUCCESS;
      cmd.mask = STATUS_MASK_FULL;
      cmd.status_known = 1'b0;
    end else begin
      cmd.status = predict_status(cmd.sqe);
      cmd.mask = STATUS_MASK_FULL;
      cmd.status_known = 1'b1;
    end

    if (qid < 0 || qid >= NUM_Q || !sq_on[qid]) begin
      mismatch($sformatf("SQE written to SQ %0d that does not exist: %s", qid, describe(cmd)));
      return;
    end
    if (sq_index < 0 || sq_index >= sq_entries[qid]) begin
      mismatch($sformatf("SQE written outside SQ %0d: %s", qid, describe(cmd)));
      return;
    end
    key = key_of(qid, cmd.cid);
    if (cmds.exists(key)) begin
      mismatch($sformatf("CID reused while outstanding: %s", describe(cmd)));
      return;
    end
    cmds[key] = cmd;
    sq_slot_cid[qid][sq_index] = cmd.cid;
    if (recently_done.exists(key)) recently_done.delete(key);
    submitted++;
  endtask

  // DOORBELLS, ignored as the block ignores them
  task automatic ref_sq_doorbell(input int qid, input int value);
    int index;
    int key;
    if (qid < 0 || qid >= NUM_Q || !sq_on[qid] || value >= sq_entries[qid]) return;
    index = sq_tail[qid];
    while (index != value) begin
      if (!sq_slot_cid[qid].exists(index)) begin
        mismatch($sformatf(
                 "SQ %0d tail rung to %0d over slot %0d with no SQE written", qid, value, index));
      end else begin
        key = key_of(qid, sq_slot_cid[qid][index]);
        if (cmds.exists(key) && cmds[key].state == CMD_WRITTEN) begin
          cmds[key].state = CMD_RUNG;
          cmds[key].position = sq_rung_count[qid];
          if (cmds[key].forwarded) forwarded++;
          rung++;
        end
        sq_slot_cid[qid].delete(index);
      end
      index = (index + 1) % sq_entries[qid];
      sq_rung_count[qid]++;
    end
    sq_tail[qid] = value;
  endtask

  task automatic ref_cq_doorbell(input int qid, input int value);
    int used;
    if (qid < 0 || qid >= NUM_Q || !cq_on[qid] || value >= cq_entries[qid]) return;
    used = ring_distance(cq_head[qid], cq_tail[qid], cq_entries[qid]);
    if (ring_distance(cq_head[qid], value, cq_entries[qid]) > used) return;
    cq_head[qid] = value;
  endtask

  // EXPECTATIONS SET BY THE TEST
  task automatic ref_data_error(input int qid, input int cid, input int kind);
    int key;
    key = key_of(qid, cid);
    if (!cmds.exists(key)) begin
      mismatch($sformatf("data error set for sq %0d cid %0d, which is not outstanding", qid, cid));
      return;
    end
    if (kind != DATA_ERR_HOST_READ && kind != DATA_ERR_HOST_WRITE && kind != DATA_ERR_PRP_LIST) begin
      mismatch($sformatf("data error kind %0d set for sq %0d cid %0d", kind, qid, cid));
      return;
    end
    if (cmds[key].forwarded || cmds[key].status != STATUS_SUCCESS) return;
    cmds[key].status = generic_error(SC_DATA_XFER_ERROR);
    cmds[key].mask   = STATUS_MASK_CODE;
    // a Read's write error may land after the status is taken and become a late event
    cmds[key].either = kind == DATA_ERR_HOST_WRITE;
  endtask

  task automatic ref_expect_error(input int qid, input int cid, input logic [14:0] status);
    int key;
    key = key_of(qid, cid);
    if (!cmds.exists(key)) begin
      mismatch($sformatf(
               "status %h expected for sq %0d cid %0d, which is not outstanding", status, qid, cid
               ));
      return;
    end
    cmds[key].status = status;
    cmds[key].mask = STATUS_MASK_CODE;
    cmds[key].either = 1'b0;
    cmds[key].status_known = 1'b1;
  endtask

  task automatic ref_fw_cpl(input int qid, input int cid, input logic [14:0] status,
                            input logic [31:0] dw0);
    fw_cpl_t entry;

    // The CQE can land before firmware sees the response to its post.
    foreach (awaiting[i]) begin
      if (awaiting[i].cid == cid && (qid < 0 || awaiting[i].sqid == qid)) begin
        if (awaiting[i].status != status || awaiting[i].dw0 != dw0)
          mismatch($sformatf(
                   "status %h DW0 %h, firmware posted %h DW0 %h: %s",
                   awaiting[i].status,
                   awaiting[i].dw0,
                   status,
                   dw0,
                   awaiting[i].where
                   ));
        awaiting.delete(i);
        return;
      end
    end

    entry.status = status;
    entry.dw0 = dw0;
    if (qid >= 0) fw_by_key[key_of(qid, cid)] = entry;
    else fw_by_cid[cid&32'hFFFF].push_back(entry);
  endtask

  // SQ HEAD BY POSITION
  // Entries are counted from the SQ's creation, so a slot the host refilled while its earlier
  // command is still in flight is told apart by count. SQHD never moves back and the host keeps
  // fewer than size entries rung past the last SQHD it has seen, so one count fits the ring
  // position.
  function automatic void check_sqhd(int sqid, int sqhd, cmd_t cmd, string where);
    int entries;
    longint unsigned passed;
    entries = sq_entries[sqid];
    passed  = sq_passed_count[sqid] + longint'(ring_distance(sq_last_sqhd[sqid], sqhd, entries));
    if (sqhd >= entries || passed > sq_rung_count[sqid] || passed <= cmd.position) begin
      mismatch($sformatf(
               "SQHD %0d out of bounds (entry %0d of %0d rung, previous SQHD %0d after %0d): %s; %s",
               sqhd,
               cmd.position,
               sq_rung_count[sqid],
               sq_last_sqhd[sqid],
               sq_passed_count[sqid],
               where,
               describe(
                   cmd
               )
               ));
      return;
    end
    sq_last_sqhd[sqid] = sqhd;
    sq_passed_count[sqid] = passed;
  endfunction

  // COMPLETIONS
  task automatic ref_cqe_seen(input int cqid, input int slot, input logic [127:0] cqe_bits);
    nvme_cqe_t cqe;
    cmd_t cmd;
    int sqid;
    int cid;
    int key;
    int sqhd;
    logic [14:0] seen;
    string where;
    string alternative;

    cqe = nvme_cqe_t'(cqe_bits);
    sqid = int'(cqe.sqid);
    cid = int'(cqe.cid);
    sqhd = int'(cqe.sqhd);
    seen = cqe.status;
    where = $sformatf(
        "CQ %0d slot %0d (sq %0d cid %0d sqhd %0d phase %0d status %h dw0 %h)",
        cqid,
        slot,
        sqid,
        cid,
        sqhd,
        cqe.phase,
        seen,
        cqe.dw0
    );

    // the CQ
    if (cqid < 0 || cqid >= NUM_Q || !cq_on[cqid]) begin
      mismatch($sformatf("CQE on a CQ that does not exist: %s", where));
      return;
    end
    if (slot != cq_tail[cqid])
      mismatch($sformatf("CQE in slot %0d, expected slot %0d: %s", slot, cq_tail[cqid], where));
    if (cqe.phase != cq_phase[cqid])
      mismatch($sformatf("CQE phase %0d, expected %0d: %s", cqe.phase, cq_phase[cqid], where));
    if ((slot + 1) % cq_entries[cqid] == cq_head[cqid] || ring_distance(
            cq_head[cqid], slot, cq_entries[cqid]
        ) < ring_distance(
            cq_head[cqid], cq_tail[cqid], cq_entries[cqid]
        ))
      mismatch(
          $sformatf(
          "CQE overwrites an entry the host has not released (head %0d): %s", cq_head[cqid], where
          ));
    if (cqe.rsvd_dw1 != '0) mismatch($sformatf("CQE dword 1 not zero: %s", where));
    cq_tail[cqid] = (slot + 1) % cq_entries[cqid];
    if (cq_tail[cqid] == 0) cq_phase[cqid] = ~cq_phase[cqid];

    // the command
    if (sqid >= NUM_Q || !sq_on[sqid]) begin
      mismatch($sformatf("CQE names an SQ that does not exist: %s", where));
      return;
    end
    if (sq_cqid[sqid] != cqid)
      mismatch($sformatf(
               "CQE on CQ %0d, but SQ %0d completes on CQ %0d: %s", cqid, sqid, sq_cqid[sqid], where
               ));
    key = key_of(sqid, cid);
    if (!cmds.exists(key)) begin
      if (recently_done.exists(key)) mismatch($sformatf("second CQE for one command: %s", where));
      else mismatch($sformatf("CQE for a command never submitted: %s", where));
      return;
    end
    cmd = cmds[key];
    if (cmd.state != CMD_RUNG) begin
      mismatch($sformatf(
               "CQE for a command whose doorbell was not rung: %s; %s", where, describe(cmd)));
      return;
    end

    check_sqhd(sqid, sqhd, cmd, where);

    // status and DW0 decided by firmware
    if (cmd.forwarded && !cmd.status_known) begin
      if (fw_by_key.exists(key)) begin
        cmd.status = fw_by_key[key].status;
        cmd.dw0 = fw_by_key[key].dw0;
        cmd.status_known = 1'b1;
        cmd.dw0_known = 1'b1;
        fw_by_key.delete(key);
      end else if (fw_by_cid.exists(cid) && fw_by_cid[cid].size() != 0) begin
        cmd.status = fw_by_cid[cid][0].status;
        cmd.dw0 = fw_by_cid[cid][0].dw0;
        cmd.status_known = 1'b1;
        cmd.dw0_known = 1'b1;
        void'(fw_by_cid[cid].pop_front());
      end
    end

    if (!cmd.status_known) begin
      awaiting.push_back('{sqid, cid, seen, cqe.dw0, $sformatf("%s; %s", where, describe(cmd))});
    end else if ((seen & cmd.mask) != (cmd.status & cmd.mask) &&
                 !(cmd.either && seen == STATUS_SUCCESS)) begin
      alternative = "";
      if (cmd.either) alternative = " or success";
      mismatch($sformatf(
               "status %h, expected %h (mask %h)%s: %s; %s",
               seen,
               cmd.status,
               cmd.mask,
               alternative,
               where,
               describe(
                   cmd
               )
               ));
    end
    if (cmd.dw0_known && cqe.dw0 != cmd.dw0)
      mismatch($sformatf("DW0 %h, expected %h: %s; %s", cqe.dw0, cmd.dw0, where, describe(cmd)));

    status_count[int'(seen)] = status_count.exists(int'(seen)) ? status_count[int'(seen)] + 1 : 1;
    cmds.delete(key);
    recently_done[key] = 1'b1;
    completed++;
  endtask

  // FIRMWARE DATA TASKS
  // Host addresses come from the model's own walk of the command's PRPs, read at the post.
  localparam int TASK_DONE = 0;
  localparam int TASK_XFER_ERROR = 1;
  localparam int TASK_PRP_OFFSET = 2;
  localparam int TASK_DISCARDED = 3;

  typedef struct {
    int tag;
    int cid;
    int slot;
    bit to_host;
    int xfer;
    int offset;
    int length;
    logic [63:0] prp1;
    logic [63:0] prp2;
    int predicted;
    bit after_reset;  // a controller reset began while the task was in flight
    bit [31:0] data[$];  // slot dwords for device to host, host dwords for host to device
    longint unsigned addr[$];
  } fw_task_t;

  fw_task_t task_live[int];  // by command tag
  fw_task_t task_ended[int];
  int task_declared[longint];  // result set by the test, by CID and transfer offset
  int tasks_posted;
  int tasks_reported;
  int tasks_discarded;
  int task_bytes_checked;

  function automatic longint task_declared_key(int cid, int offset);
    return (longint'(cid & 32'hFFFF) << 32) | longint'(offset);
  endfunction

  // An error the model cannot see in the PRPs, such as an injected response.
  task automatic ref_task_expect(input int cid, input int offset, input int result);
    task_declared[task_declared_key(cid, offset)] = result;
  endtask

  function automatic int task_pages(fw_task_t t);
    return int'(((t.prp1 & 64'hFFF) + longint'(t.xfer) + longint'(PAGE_BYTES) - 1) /
                longint'(PAGE_BYTES));
  endfunction

  // Page index of the transfer to its host page, walking the list and its chain pointers.
  // Returns 0 when the list entry has a nonzero offset.
  function automatic bit task_page(fw_task_t t, int index, output longint unsigned base);
    longint unsigned list;
    longint unsigned entry;
    int first;
    int remaining;
    int slots;
    base = 0;
    if (index == 0) begin
      base = t.prp1 & ~64'hFFF;
      return 1'b1;
    end
    if (task_pages(t) == 2) begin
      base = t.prp2;
      return 1'b1;
    end
    list = t.prp2;
    first = 1;
    remaining = task_pages(t) - 1;
    forever begin
      slots = int'((PAGE_BYTES - (list & 64'hFFF)) / 8);
      if (remaining > slots && index >= first + slots - 1) begin
        list = okn_tb_top.u_mem.read_qword(list + 8 * longint'(slots - 1));
        first += slots - 1;
        remaining -= slots - 1;
      end else begin
        entry = okn_tb_top.u_mem.read_qword(list + 8 * longint'(index - first));
        base  = entry & ~64'hFFF;
        return entry[11:0] == 12'h000;
      end
    end
  endfunction

  function automatic int task_predict(inout fw_task_t t);
    longint unsigned position;
    longint unsigned base;
    int pages;
    int page;
    pages = task_pages(t);
    if (task_declared.exists(task_declared_key(t.cid, t.offset)))
      return task_declared[task_declared_key(t.cid, t.offset)];
    if (t.prp1[1:0] != 2'b00) return TASK_PRP_OFFSET;
    if (pages == 2 && t.prp2[11:0] != 12'h000) return TASK_PRP_OFFSET;
    if (pages > 2 && t.prp2[2:0] != 3'b000) return TASK_PRP_OFFSET;
    page = -1;
    for (int k = 0; 4 * k < t.length; k++) begin
      position = (t.prp1 & 64'hFFF) + longint'(t.offset + 4 * k);
      if (int'(position >> 12) != page) begin
        page = int'(position >> 12);
        if (!task_page(t, page, base)) return TASK_PRP_OFFSET;
      end
      t.addr.push_back(base + (position & 64'hFFF));
    end
    return TASK_DONE;
  endfunction

  task automatic ref_task_posted(input int tag, input int cid, input int slot, input bit to_host,
                                 input int xfer, input int offset, input int length,
                                 input logic [63:0] prp1, input logic [63:0] prp2,
                                 input bit [31:0] slot_data[$]);
    fw_task_t t;
    if (task_live.exists(tag))
      mismatch($sformatf("TASK_POST of tag %0d taken while a task of that tag is in flight", tag));
    t.tag = tag;
    t.cid = cid;
    t.slot = slot;
    t.to_host = to_host;
    t.xfer = xfer;
    t.offset = offset;
    t.length = length;
    t.prp1 = prp1;
    t.prp2 = prp2;
    t.after_reset = 1'b0;
    t.predicted = task_predict(t);
    if (to_host) begin
      t.data = slot_data;
      if (t.data.size() != length / 4)
        mismatch($sformatf("tag %0d task of %0d bytes posted with %0d slot dwords", tag, length,
                           t.data.size()));
    end else if (t.predicted == TASK_DONE) begin
      foreach (t.addr[k]) t.data.push_back(okn_tb_top.u_mem.read_dword(t.addr[k]));
    end
    task_live[tag] = t;
    tasks_posted++;
  endtask

  task automatic ref_task_ctrl_reset();
    foreach (task_live[tag]) task_live[tag].after_reset = 1'b1;
  endtask

  // A TASK_POST that firmware began for a command it held before the reset event met the reset.
  task automatic ref_task_met_reset(input int tag);
    if (task_live.exists(tag)) task_live[tag].after_reset = 1'b1;
  endtask

  task automatic ref_task_done(input int tag, input int slot, input bit to_host, input int result);
    fw_task_t t;
    string where;
    int wrong;
    bit [31:0] seen;
    if (!task_live.exists(tag)) begin
      mismatch($sformatf("task done event for tag %0d slot %0d with no task in flight", tag, slot));
      return;
    end
    t = task_live[tag];
    task_live.delete(tag);
    tasks_reported++;
    where = $sformatf(
        "tag %0d cid %0d slot %0d %s xfer %0d offset %0d length %0d prp1 0x%0h prp2 0x%0h",
        tag,
        t.cid,
        t.slot,
        t.to_host ? "to host" : "to device",
        t.xfer,
        t.offset,
        t.length,
        t.prp1,
        t.prp2
    );
    if (slot != t.slot || to_host != t.to_host)
      mismatch($sformatf("task done names slot %0d direction %0d: %s", slot, to_host, where));
    if (result == TASK_DISCARDED) begin
      tasks_discarded++;
      if (!t.after_reset) mismatch($sformatf("task discarded with no controller reset: %s", where));
      return;
    end
    if (result != t.predicted) begin
      mismatch($sformatf("task result %0d, expected %0d: %s", result, t.predicted, where));
      return;
    end
    task_ended[tag] = t;
    if (!t.to_host || result != TASK_DONE) return;

    // every byte the task moved is in host memory by its done event
    wrong = 0;
    foreach (t.addr[k]) begin
      seen = okn_tb_top.u_mem.read_dword(t.addr[k]);
      task_bytes_checked += 4;
      if (seen != t.data[k]) begin
        if (wrong == 0)
          mismatch($sformatf(
                   "host dword at 0x%0h (transfer byte %0d) is %h, slot held %h: %s",
                   t.addr[k],
                   t.offset + 4 * k,
                   seen,
                   t.data[k],
                   where
                   ));
        wrong++;
      end
    end
    if (wrong > 1) mismatch($sformatf("%0d host dwords wrong in all: %s", wrong, where));
  endtask

  function automatic bit [31:0] ref_task_slot_dword(int tag, int index);
    if (!task_ended.exists(tag) || index >= task_ended[tag].data.size()) begin
      mismatch($sformatf("firmware checks dword %0d of tag %0d, which has no ended task", index,
                         tag));
      return 32'h0;
    end
    return task_ended[tag].data[index];
  endfunction

  // Every task the block took has reported done, once.
  task automatic ref_task_final_check();
    foreach (task_live[tag]) begin
      mismatch($sformatf("no task done event for tag %0d slot %0d offset %0d", tag,
                         task_live[tag].slot, task_live[tag].offset));
    end
    $display("REF TASKS posted %0d reported %0d discarded %0d, host bytes checked %0d",
             tasks_posted, tasks_reported, tasks_discarded, task_bytes_checked);
  endtask

  // Tasks do not survive rst_n.
  always @(negedge okn_tb_top.rst_n) begin
    task_live.delete();
    task_ended.delete();
    task_declared.delete();
  end

  // Commands of an SQ that are rung and have no CQE yet, the most Q_INFLIGHT can count.
  function automatic int ref_sq_open(int qid);
    int count;
    count = 0;
    foreach (cmds[key]) if (cmds[key].sqid == qid && cmds[key].state == CMD_RUNG) count++;
    return count;
  endfunction

  // END OF TEST
  function automatic int ref_error_count();
    return errors;
  endfunction

  task automatic ref_final_check();
    int missing;
    missing = 0;
    foreach (cmds[key]) begin
      if (cmds[key].state == CMD_RUNG) begin
        missing++;
        mismatch($sformatf("no CQE for %s, rung at %0t", describe(cmds[key]), cmds[key].submit_time
                 ));
      end
    end
    unchecked += awaiting.size();
    awaiting.delete();
    foreach (fw_by_key[fw_key]) begin
      mismatch(
          $sformatf(
          "firmware completed sq %0d cid %0d and no CQE arrived", fw_key >> 16, fw_key & 32'hFFFF));
    end
    foreach (fw_by_cid[cid]) begin
      foreach (fw_by_cid[cid][i]) begin
        mismatch($sformatf("firmware completed cid %0d and no CQE arrived", cid));
      end
    end
    fw_by_key.delete();
    fw_by_cid.delete();
    $display("REF SUMMARY submitted %0d rung %0d completed %0d forwarded %0d dropped by reset %0d",
             submitted, rung, completed, forwarded, dropped);
    $display("REF SUMMARY missing %0d unchecked status %0d mismatches %0d", missing, unchecked,
             errors);
    foreach (status_count[status]) begin
      $display("REF SUMMARY status %h: %0d", 15'(status), status_count[status]);
    end
  endtask

  initial begin
    errors = 0;
    submitted = 0;
    rung = 0;
    completed = 0;
    forwarded = 0;
    dropped = 0;
    unchecked = 0;
    ref_reset();
  end

endmodule
