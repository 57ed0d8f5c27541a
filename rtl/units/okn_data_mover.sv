// Data mover: Read and Write data paths with their shared PRP, buffer, free and done ports.
module okn_data_mover
  import okn_pkg::*;
#(
    parameter int unsigned NUM_CMD_TAGS = 1024,
    parameter int unsigned NUM_DATA_READ_TAGS = 64,
    parameter int unsigned NUM_GROUPS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,

    input logic           parse_all_xfer_valid,
    input xfer_dispatch_t parse_all_xfer,

    input  logic     parse_dm_write_valid,
    output logic     dm_parse_write_ready,
    input  cmd_tag_t parse_dm_write,

    input  logic         ftl_nvme_rd_post_valid,
    output logic         nvme_ftl_rd_post_ready,
    input  ftl_rd_post_t ftl_nvme_rd_post,
    output logic         nvme_ftl_wr_post_valid,
    input  logic         ftl_nvme_wr_post_ready,
    output ftl_wr_post_t nvme_ftl_wr_post,

    input logic     cpl_dm_cancel_valid,
    input cmd_tag_t cpl_dm_cancel,
    input logic     ftl_nvme_cpl_valid,
    input logic     nvme_ftl_cpl_ready,
    input cmd_tag_t ftl_nvme_cpl_tag,

    output logic     dm_prp_req_valid,
    input  logic     prp_dm_req_ready,
    output prp_req_t dm_prp_req,
    input  logic     prp_dm_rsp_valid,
    output logic     dm_prp_rsp_ready,
    input  prp_rsp_t prp_dm_rsp,

    output logic    dm_rd_req_valid,
    input  logic    rd_dm_req_ready,
    output rd_req_t dm_rd_req,
    input  logic    rd_dm_rsp_valid,
    output logic    dm_rd_rsp_ready,
    input  rd_rsp_t rd_dm_rsp,

    output logic     dm_wr_req_valid,
    input  logic     wr_dm_req_ready,
    output wr_req_t  dm_wr_req,
    output logic     dm_wr_beat_valid,
    input  logic     wr_dm_beat_ready,
    output wr_beat_t dm_wr_beat,

    output logic          dm_buf_req_valid,
    input  logic          buf_dm_req_ready,
    output buf_host_req_t dm_buf_req,
    input  logic          buf_dm_rdata_valid,
    input  buf_row_t      buf_dm_rdata,

    output logic  dm_buf_alloc_valid,
    output logic  dm_buf_alloc_cont,
    input  logic  buf_dm_alloc_ready,
    input  slot_t buf_dm_alloc_slot,
    output logic  dm_buf_free_valid,
    output slot_t dm_buf_free,

    output logic        dm_cpl_done_valid,
    output tag_status_t dm_cpl_done,

    input  logic        mbx_dm_task_valid,
    output logic        dm_mbx_task_ready,
    input  fw_task_t    mbx_dm_task,
    output logic        dm_mbx_task_done_valid,
    output tag_status_t dm_mbx_task_done
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_CMD_TAGS);
  localparam int unsigned PRP_PENDING = 4;

  typedef logic [NUM_CMD_TAGS-1:0] tag_vec_t;

  // DISPATCH
  // A firmware task is dispatched like a command whose transfer ends with the task, so its one
  // chunk is the last. Parse goes first. A task taken in a cycle of a parse dispatch waits one
  // cycle in a holding register, so the task ready never depends on the parse valid. The task
  // also waits while the previous task's chunk still sits in a hand-over register.
  logic           task_fire;
  logic           task_held_q;
  fw_task_t       task_held;
  logic           task_in_valid;
  fw_task_t       task_in;
  logic           task_go;
  logic           task_in_offer;
  logic           dev_task_ready;
  logic           host_task_valid_q;
  ftl_rd_post_t   host_task_q;
  logic           xfer_valid;
  logic           xfer_load;
  xfer_dispatch_t xfer;

  // The command's transfer length and the list position matter to okn_prp only.
  logic           unused_task_bits;

  assign unused_task_bits = ^{task_in.xfer_len, task_in.prp_reload};
  assign dm_mbx_task_ready = !task_held_q && !host_task_valid_q && dev_task_ready;
  assign task_fire = mbx_dm_task_valid && dm_mbx_task_ready;
  assign task_in_valid = task_held_q || task_fire;
  assign task_in = task_held_q ? task_held : mbx_dm_task;
  assign task_go = task_in_valid && !parse_all_xfer_valid;
  assign task_in_offer = task_held_q || mbx_dm_task_valid;
  assign xfer_valid = parse_all_xfer_valid || task_go;

  // The dispatch register loads whatever is offered, and only its valid follows the handshake.
  assign xfer_load = parse_all_xfer_valid || task_in_offer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_held_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      task_held_q <= 1'b0;
    end else if (task_in_valid || task_held_q) begin
      task_held_q <= task_in_valid && !task_go;
    end
  end

  always_ff @(posedge clk) begin
    if (mbx_dm_task_valid && !task_held_q) task_held <= mbx_dm_task;
  end

  always_comb begin
    xfer = parse_all_xfer;
    if (!parse_all_xfer_valid) begin
      xfer.tag         = task_in.tag;
      xfer.xfer.dir    = task_in.dir;
      xfer.xfer.length = task_in.task_end;
      xfer.xfer.prp1   = task_in.prp1;
      xfer.xfer.prp2   = task_in.prp2;
      xfer.xfer.awid   = task_in.awid;
      xfer.xfer.group  = '0;
    end
  end

  // DISPATCH REGISTER
  // Every write of a dispatch is made a cycle late from here, so the tag decode into the per-tag
  // vectors starts from flops. Parse sends the FTL command and the Write enqueue of a tag at
  // least a cycle after its dispatch, which is when these writes land.
  logic           dispatch_valid_q;
  xfer_dispatch_t dispatch_q;
  logic           dispatch_task_q;
  chunk_t         dispatch_chunk_q;
  slot_t          dispatch_slot_q;
  logic           dispatch_dev_task;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      dispatch_valid_q <= 1'b0;
    end else if (xfer_valid || dispatch_valid_q) begin
      dispatch_valid_q <= xfer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xfer_load) begin
      dispatch_q       <= xfer;
      dispatch_task_q  <= !parse_all_xfer_valid;
      dispatch_chunk_q <= task_in.chunk;
      dispatch_slot_q  <= task_in.slot;
    end
  end

  assign dispatch_dev_task = dispatch_valid_q && dispatch_task_q &&
      (dispatch_q.xfer.dir == DIR_TO_DEV);

  // ERROR REGISTERS
  logic     host_err_valid;
  cmd_tag_t host_err_tag;
  logic     host_err_offs;
  logic     dev_err_prp_valid;
  cmd_tag_t dev_err_prp_tag;
  logic     dev_err_prp_offs;
  logic     dev_err_read_valid;
  cmd_tag_t dev_err_read_tag;
  logic     host_err_valid_q;
  cmd_tag_t host_err_tag_q;
  logic     host_err_offs_q;
  logic     dev_err_prp_valid_q;
  cmd_tag_t dev_err_prp_tag_q;
  logic     dev_err_prp_offs_q;
  logic     dev_err_read_valid_q;
  cmd_tag_t dev_err_read_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_err_valid_q     <= 1'b0;
      dev_err_prp_valid_q  <= 1'b0;
      dev_err_read_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      host_err_valid_q     <= 1'b0;
      dev_err_prp_valid_q  <= 1'b0;
      dev_err_read_valid_q <= 1'b0;
    end else begin
      if (host_err_valid || host_err_valid_q) host_err_valid_q <= host_err_valid;
      if (dev_err_prp_valid || dev_err_prp_valid_q) dev_err_prp_valid_q <= dev_err_prp_valid;
      if (dev_err_read_valid || dev_err_read_valid_q) dev_err_read_valid_q <= dev_err_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (host_err_valid) begin
      host_err_tag_q  <= host_err_tag;
      host_err_offs_q <= host_err_offs;
    end
    if (dev_err_prp_valid) begin
      dev_err_prp_tag_q  <= dev_err_prp_tag;
      dev_err_prp_offs_q <= dev_err_prp_offs;
    end
    if (dev_err_read_valid) dev_err_read_tag_q <= dev_err_read_tag;
  end

  // PER-TAG STATUS
  // Every bit is written at dispatch, so stale values from an earlier command on the same tag
  // never leak into the next one.
  tag_vec_t    tag_active_q;
  tag_vec_t    tag_task_q;
  tag_vec_t    tag_read_q;
  tag_vec_t    tag_cancel_q;
  tag_vec_t    tag_err_xfer_q;
  tag_vec_t    tag_err_offs_q;
  tag_vec_t    tag_err_any;

  logic        done_load;
  cmd_tag_t    done_load_tag;
  logic        done_valid_q;
  tag_status_t done_q;
  logic        cancel_accept;
  logic        dispatch_data;

  assign tag_err_any   = tag_err_xfer_q | tag_err_offs_q;
  assign dispatch_data = dispatch_valid_q && (dispatch_q.xfer.dir != DIR_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_active_q   <= '0;
      tag_task_q     <= '0;
      tag_read_q     <= '0;
      tag_cancel_q   <= '0;
      tag_err_xfer_q <= '0;
      tag_err_offs_q <= '0;
    end else if (ctrl_all_clear) begin
      tag_active_q   <= '0;
      tag_task_q     <= '0;
      tag_read_q     <= '0;
      tag_cancel_q   <= '0;
      tag_err_xfer_q <= '0;
      tag_err_offs_q <= '0;
    end else begin
      if (done_valid_q) tag_active_q[done_q.tag[TAG_IDX_W-1:0]] <= 1'b0;
      if (cancel_accept) tag_cancel_q[cpl_dm_cancel[TAG_IDX_W-1:0]] <= 1'b1;
      if (host_err_valid_q && !tag_err_any[host_err_tag_q[TAG_IDX_W-1:0]]) begin
        if (host_err_offs_q) tag_err_offs_q[host_err_tag_q[TAG_IDX_W-1:0]] <= 1'b1;
        else tag_err_xfer_q[host_err_tag_q[TAG_IDX_W-1:0]] <= 1'b1;
      end
      if (dev_err_prp_valid_q && !tag_err_any[dev_err_prp_tag_q[TAG_IDX_W-1:0]]) begin
        if (dev_err_prp_offs_q) tag_err_offs_q[dev_err_prp_tag_q[TAG_IDX_W-1:0]] <= 1'b1;
        else tag_err_xfer_q[dev_err_prp_tag_q[TAG_IDX_W-1:0]] <= 1'b1;
      end
      if (dev_err_read_valid_q && !tag_err_any[dev_err_read_tag_q[TAG_IDX_W-1:0]]) begin
        tag_err_xfer_q[dev_err_read_tag_q[TAG_IDX_W-1:0]] <= 1'b1;
      end
      if (dispatch_data) begin
        tag_active_q[dispatch_q.tag[TAG_IDX_W-1:0]]   <= 1'b1;
        tag_task_q[dispatch_q.tag[TAG_IDX_W-1:0]]     <= dispatch_task_q;
        tag_read_q[dispatch_q.tag[TAG_IDX_W-1:0]]     <= dispatch_q.xfer.dir == DIR_TO_HOST;
        tag_cancel_q[dispatch_q.tag[TAG_IDX_W-1:0]]   <= 1'b0;
        tag_err_xfer_q[dispatch_q.tag[TAG_IDX_W-1:0]] <= 1'b0;
        tag_err_offs_q[dispatch_q.tag[TAG_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // FTL COMPLETIONS AHEAD OF THEIR CANCEL
  // The cancel bit lands CPL_CANCEL_LEAD cycles after okn_cpl takes an FTL completion, and the
  // Write post pick reads it a cycle late, so the pick also holds a record whose tag is at the
  // completion port or was taken there in any of the POST_HOLD_DEPTH - 1 cycles since. The
  // ready is left out of the port term to keep okn_cpl off the path, so a completion that waits
  // for it holds the pick too.
  logic                           cpl_taken;
  logic     [POST_HOLD_DEPTH-1:0] cpl_hold_valid;  // port, then one to three cycles after
  cmd_tag_t [POST_HOLD_DEPTH-1:0] cpl_hold_tag;
  logic     [POST_HOLD_DEPTH-1:1] cpl_taken_valid_q;
  cmd_tag_t [POST_HOLD_DEPTH-1:1] cpl_taken_tag_q;

  assign cpl_taken = ftl_nvme_cpl_valid && nvme_ftl_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_taken_valid_q <= '0;
    end else if (ctrl_all_clear) begin
      cpl_taken_valid_q <= '0;
    end else begin
      if (cpl_taken || cpl_taken_valid_q[1]) cpl_taken_valid_q[1] <= cpl_taken;
      for (int i = 2; i < POST_HOLD_DEPTH; i++) begin
        if (cpl_taken_valid_q[i-1] || cpl_taken_valid_q[i]) begin
          cpl_taken_valid_q[i] <= cpl_taken_valid_q[i-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 1; i < POST_HOLD_DEPTH; i++) begin
      if (cpl_hold_valid[i-1]) cpl_taken_tag_q[i] <= cpl_hold_tag[i-1];
    end
  end

  assign cpl_hold_valid = {cpl_taken_valid_q, ftl_nvme_cpl_valid};
  assign cpl_hold_tag   = {cpl_taken_tag_q, ftl_nvme_cpl_tag};

  // PRP PORT
  // Each side keeps at most two lookups open and takes every response, so the response channel
  // is always ready and a small FIFO of side bits routes the in-order responses. The port
  // belongs to one side at a time, handed over as for the buffer port below.
  logic                                 host_prp_req_valid;
  logic                                 host_prp_req_ready;
  prp_req_t                             host_prp_req;
  logic                                 dev_prp_req_valid;
  logic                                 dev_prp_req_ready;
  prp_req_t                             dev_prp_req;
  logic                                 prp_owner_dev_q;
  logic                                 prp_req_fire;
  logic                                 prp_side_ready;
  logic                                 prp_side_valid;
  logic                                 prp_side_dev;
  // The fill count is read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(PRP_PENDING+1)-1:0] prp_side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dm_prp_req_valid = (prp_owner_dev_q ? dev_prp_req_valid : host_prp_req_valid) &&
      prp_side_ready;
  assign dm_prp_req = prp_owner_dev_q ? dev_prp_req : host_prp_req;
  assign prp_req_fire = dm_prp_req_valid && prp_dm_req_ready;
  assign host_prp_req_ready = !prp_owner_dev_q && prp_dm_req_ready && prp_side_ready;
  assign dev_prp_req_ready = prp_owner_dev_q && prp_dm_req_ready && prp_side_ready;
  assign dm_prp_rsp_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_owner_dev_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      prp_owner_dev_q <= 1'b0;
    end else if (prp_owner_dev_q) begin
      if (host_prp_req_valid && (!dev_prp_req_valid || prp_req_fire)) prp_owner_dev_q <= 1'b0;
    end else begin
      if (dev_prp_req_valid && (!host_prp_req_valid || prp_req_fire)) prp_owner_dev_q <= 1'b1;
    end
  end

  okn_fifo #(
      .WIDTH(1),
      .DEPTH(PRP_PENDING)
  ) u_prp_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(prp_req_fire),
      .push_ready(prp_side_ready),
      .push_data (prp_owner_dev_q),
      .pop_valid (prp_side_valid),
      .pop_ready (prp_dm_rsp_valid),
      .pop_data  (prp_side_dev),
      .count     (prp_side_count)
  );

  // BUFFER HOST PORT
  // The port belongs to one side at a time, chosen a cycle ahead, so the request mux is selected
  // from a flop. A side keeps the port while its request waits, hands it over after a take when
  // the other side asks, and gives it up when it has nothing to ask. The handover from an idle
  // side costs one cycle.
  logic          host_buf_req_valid;
  logic          host_buf_req_ready;
  buf_host_req_t host_buf_req;
  logic          dev_buf_req_valid;
  logic          dev_buf_req_ready;
  buf_host_req_t dev_buf_req;
  logic          buf_owner_dev_q;
  logic          buf_fire;

  assign dm_buf_req_valid = buf_owner_dev_q ? dev_buf_req_valid : host_buf_req_valid;
  assign dm_buf_req = buf_owner_dev_q ? dev_buf_req : host_buf_req;
  assign buf_fire = dm_buf_req_valid && buf_dm_req_ready;
  assign host_buf_req_ready = !buf_owner_dev_q && buf_dm_req_ready;
  assign dev_buf_req_ready = buf_owner_dev_q && buf_dm_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_owner_dev_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      buf_owner_dev_q <= 1'b0;
    end else if (buf_owner_dev_q) begin
      if (host_buf_req_valid && (!dev_buf_req_valid || buf_fire)) buf_owner_dev_q <= 1'b0;
    end else begin
      if (dev_buf_req_valid && (!host_buf_req_valid || buf_fire)) buf_owner_dev_q <= 1'b1;
    end
  end

  // SLOT FREES
  // The free port is driven from a register, one cycle after the side's free. The host side
  // never waits, and the device side waits in a cycle the host side frees.
  logic  host_free_valid;
  logic  host_free_ready;
  slot_t host_free_slot;
  logic  dev_free_valid;
  logic  dev_free_ready;
  slot_t dev_free_slot;
  logic  free_valid_q;
  slot_t free_slot_q;

  assign host_free_ready = 1'b1;
  assign dev_free_ready = !host_free_valid;
  assign dm_buf_free_valid = free_valid_q;
  assign dm_buf_free = free_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      free_valid_q <= 1'b0;
    end else if (host_free_valid || dev_free_valid || free_valid_q) begin
      free_valid_q <= host_free_valid || dev_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (host_free_valid || dev_free_valid)
      free_slot_q <= host_free_valid ? host_free_slot : dev_free_slot;
  end

  // COMMAND DONE
  // A cancel that finds nothing of its Read in flight completes in the next cycle and wins the
  // port, because it cannot wait. The two paths stall behind it for a cycle at most. Otherwise
  // the port belongs to one path at a time, handed over as for the buffer port.
  logic     cancel_done_valid;
  cmd_tag_t cancel_done_tag;
  logic     host_done_valid;
  logic     host_done_ready;
  cmd_tag_t host_done_tag;
  logic     dev_done_valid;
  logic     dev_done_ready;
  cmd_tag_t dev_done_tag;
  logic     done_task_q;
  logic     done_owner_dev_q;
  logic     host_done_fire;
  logic     dev_done_fire;

  logic     cancel_done_q;
  cmd_tag_t cancel_done_tag_q;

  assign host_done_fire = host_done_valid && host_done_ready;
  assign dev_done_fire = dev_done_valid && dev_done_ready;
  assign host_done_ready = !cancel_done_q && !done_owner_dev_q;
  assign dev_done_ready = !cancel_done_q && done_owner_dev_q;
  assign done_load = cancel_done_q || (done_owner_dev_q ? dev_done_valid : host_done_valid);
  assign done_load_tag = cancel_done_q ? cancel_done_tag_q :
      (done_owner_dev_q ? dev_done_tag : host_done_tag);

  // The cancel's done is registered here, so the paths' readies come from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_done_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      cancel_done_q <= 1'b0;
    end else if (cancel_done_valid || cancel_done_q) begin
      cancel_done_q <= cancel_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_done_valid) cancel_done_tag_q <= cancel_done_tag;
  end

  // A done clears its active bit a cycle after it is loaded, so a cancel that meets the done in
  // either cycle is dropped here. The cancel is compared with each done source, and the done
  // pick only selects a match.
  logic cancel_meets_load;

  assign cancel_meets_load = cancel_done_q ? (cancel_done_tag_q == cpl_dm_cancel) :
      (done_owner_dev_q ? (dev_done_valid && (dev_done_tag == cpl_dm_cancel)) :
      (host_done_valid && (host_done_tag == cpl_dm_cancel)));
  assign cancel_accept = cpl_dm_cancel_valid && tag_active_q[cpl_dm_cancel[TAG_IDX_W-1:0]] &&
      !cancel_meets_load && !(done_valid_q && (done_q.tag == cpl_dm_cancel));

  nvme_status_t done_status;

  always_comb begin
    done_status = STATUS_SUCCESS;
    if (tag_err_offs_q[done_load_tag[TAG_IDX_W-1:0]]) begin
      done_status.sc = SC_INVALID_PRP_OFFSET;
    end else if (tag_err_xfer_q[done_load_tag[TAG_IDX_W-1:0]]) begin
      done_status.sc = SC_DATA_XFER_ERROR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q     <= 1'b0;
      done_task_q      <= 1'b0;
      done_q           <= '0;
      done_owner_dev_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      done_valid_q     <= 1'b0;
      done_task_q      <= 1'b0;
      done_q           <= '0;
      done_owner_dev_q <= 1'b0;
    end else begin
      if (done_load || done_valid_q) done_valid_q <= done_load;
      if (done_load) begin
        done_task_q   <= tag_task_q[done_load_tag[TAG_IDX_W-1:0]];
        done_q.tag    <= done_load_tag;
        done_q.status <= done_status;
      end
      if (done_owner_dev_q) begin
        if (host_done_valid && (!dev_done_valid || dev_done_fire)) done_owner_dev_q <= 1'b0;
      end else begin
        if (dev_done_valid && (!host_done_valid || host_done_fire)) done_owner_dev_q <= 1'b1;
      end
    end
  end

  assign dm_cpl_done_valid = done_valid_q && !done_task_q;
  assign dm_cpl_done = done_q;
  assign dm_mbx_task_done_valid = done_valid_q && done_task_q;
  assign dm_mbx_task_done = done_q;

  // TASK CHUNK TO THE READ RING
  // The chunk goes in ahead of the FTL's posts, from the cycle the dispatch register writes the
  // context, so the planner reads the context a cycle after that write at the earliest.
  logic         host_post_valid;
  logic         host_post_ready;
  ftl_rd_post_t host_post;

  assign host_post_valid = host_task_valid_q || ftl_nvme_rd_post_valid;
  assign host_post = host_task_valid_q ? host_task_q : ftl_nvme_rd_post;
  assign nvme_ftl_rd_post_ready = host_post_ready && !host_task_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_task_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      host_task_valid_q <= 1'b0;
    end else if (task_go && (task_in.dir == DIR_TO_HOST)) begin
      host_task_valid_q <= 1'b1;
    end else if (host_post_ready) begin
      host_task_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (task_in_offer && !parse_all_xfer_valid && !host_task_valid_q) begin
      host_task_q.tag   <= task_in.tag;
      host_task_q.chunk <= task_in.chunk;
      host_task_q.slot  <= task_in.slot;
      host_task_q.bytes <= task_in.bytes;
    end
  end

  // READ DATA TO THE HOST
  okn_dm_to_host #(
      .NUM_CMD_TAGS(NUM_CMD_TAGS)
  ) u_to_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (dispatch_valid_q),
      .parse_all_xfer        (dispatch_q),
      .tag_cancel            (tag_cancel_q),
      .tag_err_any           (tag_err_any),
      .tag_task              (tag_task_q),
      .host_err_valid        (host_err_valid),
      .host_err_tag          (host_err_tag),
      .host_err_offs         (host_err_offs),
      .ftl_nvme_rd_post_valid(host_post_valid),
      .nvme_ftl_rd_post_ready(host_post_ready),
      .ftl_nvme_rd_post      (host_post),
      .cancel_valid          (cpl_dm_cancel_valid),
      .cancel_tag            (cpl_dm_cancel),
      .tag_read_active       (tag_active_q & tag_read_q),
      .cancel_done_valid     (cancel_done_valid),
      .cancel_done_tag       (cancel_done_tag),
      .prp_req_valid         (host_prp_req_valid),
      .prp_req_ready         (host_prp_req_ready),
      .prp_req               (host_prp_req),
      .prp_rsp_valid         (prp_dm_rsp_valid && prp_side_valid && !prp_side_dev),
      .prp_rsp               (prp_dm_rsp),
      .dm_wr_req_valid       (dm_wr_req_valid),
      .wr_dm_req_ready       (wr_dm_req_ready),
      .dm_wr_req             (dm_wr_req),
      .dm_wr_beat_valid      (dm_wr_beat_valid),
      .wr_dm_beat_ready      (wr_dm_beat_ready),
      .dm_wr_beat            (dm_wr_beat),
      .buf_req_valid         (host_buf_req_valid),
      .buf_req_ready         (host_buf_req_ready),
      .buf_req               (host_buf_req),
      .buf_rdata_valid       (buf_dm_rdata_valid),
      .buf_rdata             (buf_dm_rdata),
      .free_valid            (host_free_valid),
      .free_ready            (host_free_ready),
      .free_slot             (host_free_slot),
      .done_valid            (host_done_valid),
      .done_ready            (host_done_ready),
      .done_tag              (host_done_tag)
  );

  // WRITE DATA FROM THE HOST
  okn_dm_to_dev #(
      .NUM_CMD_TAGS      (NUM_CMD_TAGS),
      .NUM_DATA_READ_TAGS(NUM_DATA_READ_TAGS),
      .NUM_GROUPS        (NUM_GROUPS)
  ) u_to_dev (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_all_quiesce      (ctrl_all_quiesce),
      .ctrl_all_clear        (ctrl_all_clear),
      .parse_all_xfer_valid  (dispatch_valid_q),
      .parse_all_xfer        (dispatch_q),
      .task_valid            (dispatch_dev_task),
      .task_chunk            (dispatch_chunk_q),
      .task_slot             (dispatch_slot_q),
      .task_ready            (dev_task_ready),
      .parse_dm_write_valid  (parse_dm_write_valid),
      .dm_parse_write_ready  (dm_parse_write_ready),
      .parse_dm_write        (parse_dm_write),
      .tag_cancel            (tag_cancel_q),
      .tag_err_any           (tag_err_any),
      .cpl_hold_valid        (cpl_hold_valid),
      .cpl_hold_tag          (cpl_hold_tag),
      .dev_err_prp_valid     (dev_err_prp_valid),
      .dev_err_prp_tag       (dev_err_prp_tag),
      .dev_err_prp_offs      (dev_err_prp_offs),
      .dev_err_read_valid    (dev_err_read_valid),
      .dev_err_read_tag      (dev_err_read_tag),
      .nvme_ftl_wr_post_valid(nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready(ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post      (nvme_ftl_wr_post),
      .prp_req_valid         (dev_prp_req_valid),
      .prp_req_ready         (dev_prp_req_ready),
      .prp_req               (dev_prp_req),
      .prp_rsp_valid         (prp_dm_rsp_valid && prp_side_valid && prp_side_dev),
      .prp_rsp               (prp_dm_rsp),
      .dm_rd_req_valid       (dm_rd_req_valid),
      .rd_dm_req_ready       (rd_dm_req_ready),
      .dm_rd_req             (dm_rd_req),
      .rd_dm_rsp_valid       (rd_dm_rsp_valid),
      .dm_rd_rsp_ready       (dm_rd_rsp_ready),
      .rd_dm_rsp             (rd_dm_rsp),
      .buf_req_valid         (dev_buf_req_valid),
      .buf_req_ready         (dev_buf_req_ready),
      .buf_req               (dev_buf_req),
      .dm_buf_alloc_valid    (dm_buf_alloc_valid),
      .dm_buf_alloc_cont     (dm_buf_alloc_cont),
      .buf_dm_alloc_ready    (buf_dm_alloc_ready),
      .buf_dm_alloc_slot     (buf_dm_alloc_slot),
      .free_valid            (dev_free_valid),
      .free_ready            (dev_free_ready),
      .free_slot             (dev_free_slot),
      .done_valid            (dev_done_valid),
      .done_ready            (dev_done_ready),
      .done_tag              (dev_done_tag)
  );

endmodule
