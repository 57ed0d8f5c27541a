// Flash translation layer model on the FTL channels and the staging buffer media port.
module okn_tb_ftl
  import okn_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         nvme_ftl_cmd_valid,
    output logic         ftl_nvme_cmd_ready,
    input  ftl_cmd_t     nvme_ftl_cmd,
    input  logic         nvme_ftl_grant_valid,
    output logic         ftl_nvme_grant_ready,
    input  slot_t        nvme_ftl_grant,
    output logic         ftl_nvme_rd_post_valid,
    input  logic         nvme_ftl_rd_post_ready,
    output ftl_rd_post_t ftl_nvme_rd_post,
    input  logic         nvme_ftl_wr_post_valid,
    output logic         ftl_nvme_wr_post_ready,
    input  ftl_wr_post_t nvme_ftl_wr_post,
    output logic         ftl_nvme_release_valid,
    input  logic         nvme_ftl_release_ready,
    output slot_t        ftl_nvme_release,
    output logic         ftl_nvme_cpl_valid,
    input  logic         nvme_ftl_cpl_ready,
    output ftl_cpl_t     ftl_nvme_cpl,
    input  logic         nvme_ftl_abort_req,
    output logic         ftl_nvme_abort_ack,
    output logic         ftl_buf_req_valid,
    input  logic         buf_ftl_req_ready,
    output media_req_t   ftl_buf_req,
    input  logic         buf_ftl_rdata_valid,
    input  buf_row_t     buf_ftl_rdata
);

  localparam int unsigned NUM_TAGS = MAX_CMD_TAGS;
  localparam int unsigned ROWS_PER_SLOT = CHUNK_BYTES / 64;
  localparam int unsigned MEDIA_DEPTH = 4;

  // TIMING KNOBS
  int cmd_ready_pct = 100;
  int grant_ready_pct = 100;
  int wr_post_ready_pct = 100;
  int lat_min = 4;
  int lat_max = 40;
  int cpl_lat_min = 1;
  int cpl_lat_max = 10;
  int flush_lat = 50;
  int release_lat = 2;
  int abort_lat = 20;
  bit cpl_hold = 1'b0;  // completions wait while set, then leave back to back
  int cpl_pass = 0;  // completions let through while cpl_hold is set

  // ERROR INJECTION: a command at this SLBA posts some chunks, then completes with this status
  logic [14:0] inject_status[longint unsigned];
  int inject_chunks[longint unsigned];

  // ERROR ON A WRITE POST: the post of this chunk of a Write at this SLBA is answered with an error
  // completion, offered this many cycles after the first cycle the model can answer in
  logic [14:0] post_error_status[longint unsigned];
  int post_error_chunk[longint unsigned];
  int post_error_delay[longint unsigned];

  // NAMESPACE FORMATS
  bit ns_lba_4k[MAX_NAMESPACES+1];

  function automatic void set_ns(int nsid, bit lba_4k);
    ns_lba_4k[nsid] = lba_4k;
  endfunction

  function automatic void inject(longint unsigned slba, int chunks, logic [14:0] status);
    inject_status[slba] = status;
    inject_chunks[slba] = chunks;
  endfunction

  function automatic void inject_post_error(longint unsigned slba, int chunk, int delay,
                                            logic [14:0] status);
    post_error_status[slba] = status;
    post_error_chunk[slba]  = chunk;
    post_error_delay[slba]  = delay;
  endfunction

  // COMMANDS IN THE FTL
  typedef struct {
    ftl_cmd_t cmd;
    longint unsigned due;
    longint unsigned bytes;
    int chunks;
    int next_chunk;
    bit error_cpl;
  } cmd_rec_t;

  cmd_rec_t cmds[int];
  int read_q[$];
  longint unsigned completed_cycle[int];  // completion taken, until the tag is issued again
  longint unsigned post_offered;  // cycle the Write post now on the channel was first valid
  bit post_waiting;  // a Write post was valid and not taken at the last edge

  // OUTPUT QUEUES
  typedef struct {
    bit is_cpl;
    ftl_rd_post_t post;
    ftl_cpl_t cpl;
    bit last;
  } post_rec_t;

  typedef struct {
    ftl_cpl_t cpl;
    longint unsigned due;
  } cpl_rec_t;

  typedef struct {
    slot_t slot;
    longint unsigned due;
  } release_rec_t;

  typedef struct {
    int tag;
    int chunk;
    int row;
    int bytes;
    slot_t slot;
    bit last_row;
  } return_rec_t;

  typedef struct {
    media_req_t req;
    bit has_post;
    post_rec_t post;
    bit has_return;
    return_rec_t ret;
  } media_rec_t;

  post_rec_t post_q[$];
  cpl_rec_t cpl_q[$];
  release_rec_t release_q[$];
  media_rec_t media_q[$];
  return_rec_t return_q[$];
  slot_t granted[$];

  // READ FILL STATE
  int fill_tag;
  int fill_chunk;
  int fill_row;
  int fill_rows;
  int fill_bytes;
  int fill_slot;

  // ABORT STATE
  bit aborting;
  longint unsigned abort_due;

  // STATISTICS
  longint unsigned cycle;
  int cmds_taken;
  int cmds_completed;
  int chunks_posted;
  int chunks_checked;
  int grants_taken;
  int slots_released;
  int aborts;
  int posts_after_cpl;
  longint unsigned media_rows;
  longint unsigned grant_wait_cycles;

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic longint unsigned cmd_bytes(ftl_cmd_t cmd);
    bit lba_4k;
    if (cmd.opcode == OPC_FLUSH) return 0;
    lba_4k = (cmd.nsid >= 1 && cmd.nsid <= MAX_NAMESPACES) ? ns_lba_4k[cmd.nsid] : 1'b0;
    return longint'(cmd.nlb + 1) * (lba_4k ? 4096 : 512);
  endfunction

  function automatic int chunk_bytes(int tag, int chunk);
    longint unsigned rest;
    rest = cmds[tag].bytes - longint'(chunk) * CHUNK_BYTES;
    return rest > CHUNK_BYTES ? CHUNK_BYTES : int'(rest);
  endfunction

  // Dword k of row r of a chunk, as the host pattern lays it out.
  function automatic bit [31:0] chunk_dword(int tag, int chunk, int row, int k);
    ftl_cmd_t cmd;
    longint unsigned offset;
    int block_bytes;
    cmd = cmds[tag].cmd;
    block_bytes = ns_lba_4k[cmd.nsid] ? 4096 : 512;
    offset = longint'(chunk) * CHUNK_BYTES + longint'(row) * 64 + longint'(k) * 4;
    return okn_tb_top.pattern_dword(
        int'(cmd.nsid), cmd.slba + offset / block_bytes, int'((offset % block_bytes) / 4)
    );
  endfunction

  function automatic void push_cpl(int tag, logic [14:0] status, int delay);
    cpl_rec_t rec;
    rec.cpl.tag = cmd_tag_t'(tag);
    rec.cpl.status = status;
    rec.due = cycle + longint'(delay);
    cpl_q.push_back(rec);
  endfunction

  function automatic void take_cmd(ftl_cmd_t cmd);
    cmd_rec_t rec;
    int tag;
    tag = int'(cmd.tag);
    if (cmds.exists(tag))
      okn_tb_top.tb_error($sformatf("FTL command with tag %0d already in use", tag));
    if (cmd.opcode != OPC_READ && cmd.opcode != OPC_WRITE && cmd.opcode != OPC_FLUSH)
      okn_tb_top.tb_error($sformatf("FTL command tag %0d opcode %0h", tag, cmd.opcode));
    rec.cmd = cmd;
    rec.due = cycle + longint'(rand_range(lat_min, lat_max));
    rec.bytes = cmd_bytes(cmd);
    rec.chunks = int'((rec.bytes + CHUNK_BYTES - 1) / CHUNK_BYTES);
    rec.next_chunk = 0;
    rec.error_cpl = 1'b0;
    cmds[tag] = rec;
    completed_cycle.delete(tag);
    cmds_taken++;
    case (cmd.opcode)
      OPC_READ:  read_q.push_back(tag);
      OPC_FLUSH: push_cpl(tag, '0, flush_lat + rand_range(0, lat_max));
      default: begin
        if (inject_status.exists(cmd.slba) && inject_chunks[cmd.slba] == 0) begin
          cmds[tag].error_cpl = 1'b1;
          push_cpl(tag, inject_status[cmd.slba], rand_range(lat_min, lat_max));
        end
      end
    endcase
  endfunction

  // Write data posted by the block: check order, then read the slot back.
  function automatic void take_wr_post(ftl_wr_post_t post);
    int tag;
    int rows;
    media_rec_t media;
    return_rec_t ret;
    tag = int'(post.tag);

    // A post already valid when the completion was taken may still be taken. Any later one is an
    // error, and its slot is still released so that it does not also hang the write path.
    if (!cmds.exists(tag) && completed_cycle.exists(tag)) begin
      if (post_offered <= completed_cycle[tag]) begin
        finish_write_chunk(tag, int'(post.chunk), post.slot);
        return;
      end
      posts_after_cpl++;
      okn_tb_top.tb_error($sformatf(
                          "write post for tag %0d chunk %0d offered in cycle %0d, after the FTL completed the tag in cycle %0d",
                          tag,
                          post.chunk,
                          post_offered,
                          completed_cycle[tag]
                          ));
      finish_write_chunk(tag, int'(post.chunk), post.slot);
      return;
    end
    if (!cmds.exists(tag) || cmds[tag].cmd.opcode != OPC_WRITE) begin
      okn_tb_top.tb_error($sformatf("write post for tag %0d that is no Write", tag));
      return;
    end
    if (int'(post.chunk) != cmds[tag].next_chunk)
      okn_tb_top.tb_error(
          $sformatf(
          "write post tag %0d chunk %0d, expected chunk %0d", tag, post.chunk, cmds[tag].next_chunk
          ));
    if (int'(post.bytes) != chunk_bytes(tag, int'(post.chunk)))
      okn_tb_top.tb_error($sformatf(
                          "write post tag %0d chunk %0d with %0d bytes, expected %0d",
                          tag,
                          post.chunk,
                          post.bytes,
                          chunk_bytes(
                              tag, int'(post.chunk)
                          )
                          ));
    cmds[tag].next_chunk = int'(post.chunk) + 1;
    if (post_error_status.exists(cmds[tag].cmd.slba) && !cmds[tag].error_cpl &&
        post_error_chunk[cmds[tag].cmd.slba] == int'(post.chunk)) begin
      cmds[tag].error_cpl = 1'b1;
      push_cpl(tag, post_error_status[cmds[tag].cmd.slba],
               1 + post_error_delay[cmds[tag].cmd.slba]);
    end
    if (post.error) begin
      finish_write_chunk(tag, int'(post.chunk), post.slot);
      return;
    end
    rows = (int'(post.bytes) + 63) / 64;
    for (int row = 0; row < rows; row++) begin
      media.req.write = 1'b0;
      media.req.slot = post.slot;
      media.req.row = row_t'(row);
      media.req.dword_en = '1;
      media.req.data = '0;
      media.has_post = 1'b0;
      media.post = '{default: '0};
      ret.tag = tag;
      ret.chunk = int'(post.chunk);
      ret.row = row;
      ret.bytes = int'(post.bytes);
      ret.slot = post.slot;
      ret.last_row = row == rows - 1;
      media.has_return = 1'b1;
      media.ret = ret;
      media_q.push_back(media);
    end
  endfunction

  function automatic void finish_write_chunk(int tag, int chunk, slot_t slot);
    release_rec_t rel;
    rel.slot = slot;
    rel.due  = cycle + longint'(release_lat);
    release_q.push_back(rel);
    chunks_checked++;
    if (!cmds.exists(tag)) return;
    if (chunk == cmds[tag].chunks - 1 && !cmds[tag].error_cpl)
      push_cpl(tag, '0, rand_range(cpl_lat_min, cpl_lat_max));
    if (!cmds[tag].error_cpl && inject_status.exists(
            cmds[tag].cmd.slba
        ) && inject_chunks[cmds[tag].cmd.slba] == chunk + 1 && chunk != cmds[tag].chunks - 1) begin
      cmds[tag].error_cpl = 1'b1;
      push_cpl(tag, inject_status[cmds[tag].cmd.slba], rand_range(cpl_lat_min, cpl_lat_max));
    end
  endfunction

  function automatic void take_rdata(buf_row_t data);
    return_rec_t ret;
    bit [31:0] expect_dword;
    if (return_q.size() == 0) begin
      okn_tb_top.tb_error("media read data with no request outstanding");
      return;
    end
    ret = return_q.pop_front();
    if (ret.tag >= 0 && cmds.exists(ret.tag)) begin
      for (int k = 0; k < 16; k++) begin
        if (ret.row * 64 + k * 4 >= ret.bytes) break;
        expect_dword = chunk_dword(ret.tag, ret.chunk, ret.row, k);
        if (data[k*32+:32] != expect_dword) begin
          okn_tb_top.tb_error($sformatf(
                              "Write tag %0d chunk %0d row %0d dword %0d: expected %h seen %h",
                              ret.tag,
                              ret.chunk,
                              ret.row,
                              k,
                              expect_dword,
                              data[k*32+:32]
                              ));
          break;
        end
      end
    end
    if (ret.last_row) finish_write_chunk(ret.tag, ret.chunk, ret.slot);
  endfunction

  // Read fill: one row per cycle into granted slots, post after the last row is accepted.
  function automatic void fill_step();
    media_rec_t media;
    longint unsigned key;
    if (fill_tag < 0) begin
      if (read_q.size() == 0 || cmds[read_q[0]].due > cycle) return;
      fill_tag   = read_q.pop_front();
      fill_chunk = 0;
      fill_slot  = -1;
    end
    key = cmds[fill_tag].cmd.slba;
    if (fill_slot < 0) begin
      if (inject_status.exists(key) && inject_chunks[key] == fill_chunk) begin
        post_rec_t marker;
        // The completion must follow the post of the last filled chunk, which waits in the
        // media queue until its rows are written.
        if (media_q.size() != 0) return;
        marker.is_cpl = 1'b1;
        marker.cpl.tag = cmd_tag_t'(fill_tag);
        marker.cpl.status = inject_status[key];
        marker.post = '0;
        marker.last = 1'b1;
        cmds[fill_tag].error_cpl = 1'b1;
        post_q.push_back(marker);
        fill_tag = -1;
        return;
      end
      if (granted.size() == 0) begin
        grant_wait_cycles++;
        return;
      end
      fill_slot  = int'(granted.pop_front());
      fill_row   = 0;
      fill_bytes = chunk_bytes(fill_tag, fill_chunk);
      fill_rows  = (fill_bytes + 63) / 64;
    end
    media.req.write = 1'b1;
    media.req.slot = slot_t'(fill_slot);
    media.req.row = row_t'(fill_row);
    media.req.dword_en = '1;
    for (int k = 0; k < 16; k++)
    media.req.data[k*32+:32] = chunk_dword(fill_tag, fill_chunk, fill_row, k);
    media.has_post = fill_row == fill_rows - 1;
    media.post.is_cpl = 1'b0;
    media.post.post.tag = cmd_tag_t'(fill_tag);
    media.post.post.chunk = chunk_t'(fill_chunk);
    media.post.post.slot = slot_t'(fill_slot);
    media.post.post.bytes = chunk_bytes_t'(fill_bytes);
    media.post.cpl = '0;
    media.post.last = fill_chunk == cmds[fill_tag].chunks - 1;
    media.has_return = 1'b0;
    media.ret = '{default: 0};
    media_q.push_back(media);
    fill_row++;
    if (fill_row == fill_rows) begin
      fill_slot = -1;
      fill_chunk++;
      if (fill_chunk == cmds[fill_tag].chunks) fill_tag = -1;
    end
  endfunction

  function automatic void forget_all();
    cmds.delete();
    read_q.delete();
    post_q.delete();
    cpl_q.delete();
    release_q.delete();
    granted.delete();
    completed_cycle.delete();
    fill_tag  = -1;
    fill_slot = -1;
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftl_nvme_cmd_ready <= 1'b0;
      ftl_nvme_grant_ready <= 1'b0;
      ftl_nvme_rd_post_valid <= 1'b0;
      ftl_nvme_rd_post <= '0;
      ftl_nvme_wr_post_ready <= 1'b0;
      ftl_nvme_release_valid <= 1'b0;
      ftl_nvme_release <= '0;
      ftl_nvme_cpl_valid <= 1'b0;
      ftl_nvme_cpl <= '0;
      ftl_nvme_abort_ack <= 1'b0;
      ftl_buf_req_valid <= 1'b0;
      ftl_buf_req <= '0;
      forget_all();
      media_q.delete();
      return_q.delete();
      aborting = 1'b0;
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;

      // commands and grants
      if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready && !aborting) take_cmd(nvme_ftl_cmd);
      if (nvme_ftl_grant_valid && ftl_nvme_grant_ready && !aborting) begin
        granted.push_back(nvme_ftl_grant);
        grants_taken++;
      end
      ftl_nvme_cmd_ready   <= aborting || chance(cmd_ready_pct);
      ftl_nvme_grant_ready <= aborting || chance(grant_ready_pct);

      // write posts
      if (nvme_ftl_wr_post_valid && !post_waiting) post_offered = okn_tb_top.cycle;
      if (nvme_ftl_wr_post_valid && ftl_nvme_wr_post_ready && !aborting)
        take_wr_post(nvme_ftl_wr_post);
      post_waiting = nvme_ftl_wr_post_valid && !ftl_nvme_wr_post_ready;
      ftl_nvme_wr_post_ready <= aborting || chance(wr_post_ready_pct);

      // media port, then read data three cycles later
      if (ftl_buf_req_valid && buf_ftl_req_ready) begin
        media_rec_t done;
        media_rows++;
        done = media_q.pop_front();
        if (done.has_post && !aborting) post_q.push_back(done.post);
        if (done.has_return) return_q.push_back(done.ret);
      end
      if (buf_ftl_rdata_valid) take_rdata(buf_ftl_rdata);
      if (!aborting) begin
        for (int i = 0; i < 2 && media_q.size() < MEDIA_DEPTH; i++) fill_step();
      end
      ftl_buf_req_valid <= media_q.size() != 0;
      if (media_q.size() != 0) ftl_buf_req <= media_q[0].req;

      // read posts and completion markers in order
      if (ftl_nvme_rd_post_valid && nvme_ftl_rd_post_ready) begin
        post_rec_t sent;
        sent = post_q.pop_front();
        chunks_posted++;
        if (sent.last) push_cpl(int'(sent.post.tag), '0, rand_range(cpl_lat_min, cpl_lat_max));
      end
      while (post_q.size() != 0 && post_q[0].is_cpl) begin
        post_rec_t marker;
        marker = post_q.pop_front();
        push_cpl(int'(marker.cpl.tag), marker.cpl.status, rand_range(cpl_lat_min, cpl_lat_max));
      end
      ftl_nvme_rd_post_valid <= post_q.size() != 0 && !aborting;
      if (post_q.size() != 0) ftl_nvme_rd_post <= post_q[0].post;

      // slot releases
      if (ftl_nvme_release_valid && nvme_ftl_release_ready) begin
        void'(release_q.pop_front());
        slots_released++;
      end
      ftl_nvme_release_valid <= release_q.size() != 0 && release_q[0].due <= cycle + 1 && !aborting;
      if (release_q.size() != 0) ftl_nvme_release <= release_q[0].slot;

      // completions, each tag exactly once
      if (ftl_nvme_cpl_valid && nvme_ftl_cpl_ready) begin
        cpl_rec_t sent;
        sent = cpl_q.pop_front();
        cmds_completed++;
        if (cpl_hold && cpl_pass > 0) cpl_pass--;
        if (!cmds.exists(int'(sent.cpl.tag)))
          okn_tb_top.tb_error($sformatf("FTL completed tag %0d twice", sent.cpl.tag));
        cmds.delete(int'(sent.cpl.tag));
        completed_cycle[int'(sent.cpl.tag)] = okn_tb_top.cycle;
      end
      ftl_nvme_cpl_valid <= cpl_q.size() != 0 && cpl_q[0].due <= cycle + 1 && !aborting &&
          (!cpl_hold || cpl_pass > 0 || (ftl_nvme_cpl_valid && !nvme_ftl_cpl_ready));
      if (cpl_q.size() != 0) ftl_nvme_cpl <= cpl_q[0].cpl;

      // abort handshake: forget everything once the media port is quiet
      if (nvme_ftl_abort_req && !aborting && !ftl_nvme_abort_ack) begin
        aborting = 1'b1;
        aborts++;
        abort_due = cycle + longint'(abort_lat);
        forget_all();
        // Requests not yet taken are dropped with their slots, so the port goes quiet at once.
        media_q.delete();
        ftl_buf_req_valid <= 1'b0;
        ftl_nvme_rd_post_valid <= 1'b0;
        ftl_nvme_release_valid <= 1'b0;
        ftl_nvme_cpl_valid <= 1'b0;
      end
      if (aborting) begin
        forget_all();
        if (return_q.size() == 0 && media_q.size() == 0 && cycle >= abort_due)
          ftl_nvme_abort_ack <= 1'b1;
        if (!nvme_ftl_abort_req && ftl_nvme_abort_ack) begin
          ftl_nvme_abort_ack <= 1'b0;
          aborting = 1'b0;
        end
      end else if (!nvme_ftl_abort_req) begin
        ftl_nvme_abort_ack <= 1'b0;
      end
    end
  end

  initial begin
    fill_tag  = -1;
    fill_slot = -1;
  end

endmodule
