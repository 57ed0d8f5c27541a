// Directed PRP1-only Read through the synthesized okn_top, for Icarus Verilog.
`timescale 1ns / 10ps
module tb_gate_read;
  import okn_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TIMEOUT_CYCLES = 20000;

  // HOST MEMORY MAP
  localparam logic [63:0] HOST_BASE = 64'h0000_0008_0000_0000;
  localparam int unsigned HOST_BYTES = 32768;
  localparam int unsigned ASQ_OFFSET = 'h0000;
  localparam int unsigned ACQ_OFFSET = 'h1000;
  localparam int unsigned IO_SQ_OFFSET = 'h2000;
  localparam int unsigned IO_CQ_OFFSET = 'h3000;
  localparam int unsigned DATA_OFFSET = 'h4000;
  localparam int unsigned MSIX_OFFSET = 'h5000;
  localparam logic [7:0] GUARD_BYTE = 8'hEE;
  localparam int unsigned READ_LATENCY = 6;

  // COMMAND UNDER TEST
  localparam int unsigned IO_QID = 1;
  localparam int unsigned IO_VECTOR = 1;
  localparam int unsigned QUEUE_ENTRIES = 16;
  localparam logic [15:0] READ_CID = 16'h5A17;
  localparam logic [63:0] READ_SLBA = 64'h20;
  localparam logic [15:0] READ_NLB = 16'd3;  // four 512-byte blocks
  localparam int unsigned READ_BYTES = 2048;
  localparam int unsigned PRP1_OFFSET = 'h100;
  localparam logic [31:0] MSIX_DATA = 32'hB000_0000 | IO_VECTOR;

  // MAILBOX OFFSETS
  localparam logic [15:0] MBX_Q_QID = 16'h050;
  localparam logic [15:0] MBX_Q_BASE_LO = 16'h054;
  localparam logic [15:0] MBX_Q_BASE_HI = 16'h058;
  localparam logic [15:0] MBX_Q_SIZE = 16'h05C;
  localparam logic [15:0] MBX_Q_ATTR = 16'h060;
  localparam logic [15:0] MBX_Q_CMD = 16'h064;
  localparam logic [15:0] MBX_NS_SEL = 16'h0A0;
  localparam logic [15:0] MBX_NS_SIZE_LO = 16'h0A4;
  localparam logic [15:0] MBX_NS_SIZE_HI = 16'h0A8;
  localparam logic [15:0] MBX_NS_ATTR = 16'h0AC;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // DESIGN PORTS
  logic               host_bar_awvalid;
  logic               bar_host_awready;
  axil_ax_t           host_bar_aw;
  logic               host_bar_wvalid;
  logic               bar_host_wready;
  axil_w_t            host_bar_w;
  logic               bar_host_bvalid;
  logic               host_bar_bready;
  logic         [1:0] bar_host_bresp;
  logic               host_bar_arvalid;
  logic               bar_host_arready;
  axil_ax_t           host_bar_ar;
  logic               bar_host_rvalid;
  logic               host_bar_rready;
  axil_r_t            bar_host_r;

  logic               dma_host_awvalid;
  logic               host_dma_awready;
  axi_ax_t            dma_host_aw;
  logic               dma_host_wvalid;
  logic               host_dma_wready;
  axi_w_t             dma_host_w;
  logic               host_dma_bvalid;
  logic               dma_host_bready;
  axi_b_t             host_dma_b;
  logic               dma_host_arvalid;
  logic               host_dma_arready;
  axi_ax_t            dma_host_ar;
  logic               host_dma_rvalid;
  logic               dma_host_rready;
  axi_r_t             host_dma_r;

  logic               pcie_intr_msix_enable;
  logic               pcie_intr_function_mask;

  logic               fw_mbx_awvalid;
  logic               mbx_fw_awready;
  axil_ax_t           fw_mbx_aw;
  logic               fw_mbx_wvalid;
  logic               mbx_fw_wready;
  axil_w_t            fw_mbx_w;
  logic               mbx_fw_bvalid;
  logic               fw_mbx_bready;
  logic         [1:0] mbx_fw_bresp;
  logic               fw_mbx_arvalid;
  logic               mbx_fw_arready;
  axil_ax_t           fw_mbx_ar;
  logic               mbx_fw_rvalid;
  logic               fw_mbx_rready;
  axil_r_t            mbx_fw_r;
  logic               mbx_fw_irq;

  logic               nvme_ftl_cmd_valid;
  logic               ftl_nvme_cmd_ready;
  ftl_cmd_t           nvme_ftl_cmd;
  logic               nvme_ftl_grant_valid;
  logic               ftl_nvme_grant_ready;
  slot_t              nvme_ftl_grant;
  logic               ftl_nvme_rd_post_valid;
  logic               nvme_ftl_rd_post_ready;
  ftl_rd_post_t       ftl_nvme_rd_post;
  logic               nvme_ftl_wr_post_valid;
  logic               ftl_nvme_wr_post_ready;
  ftl_wr_post_t       nvme_ftl_wr_post;
  logic               ftl_nvme_release_valid;
  logic               nvme_ftl_release_ready;
  slot_t              ftl_nvme_release;
  logic               ftl_nvme_cpl_valid;
  logic               nvme_ftl_cpl_ready;
  ftl_cpl_t           ftl_nvme_cpl;
  logic               nvme_ftl_abort_req;
  logic               ftl_nvme_abort_ack;

  logic               ftl_buf_req_valid;
  logic               buf_ftl_req_ready;
  media_req_t         ftl_buf_req;
  logic               buf_ftl_rdata_valid;
  buf_row_t           buf_ftl_rdata;

  // DESIGN
  okn_top u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_bar_awvalid       (host_bar_awvalid),
      .bar_host_awready       (bar_host_awready),
      .host_bar_aw            (host_bar_aw),
      .host_bar_wvalid        (host_bar_wvalid),
      .bar_host_wready        (bar_host_wready),
      .host_bar_w             (host_bar_w),
      .bar_host_bvalid        (bar_host_bvalid),
      .host_bar_bready        (host_bar_bready),
      .bar_host_bresp         (bar_host_bresp),
      .host_bar_arvalid       (host_bar_arvalid),
      .bar_host_arready       (bar_host_arready),
      .host_bar_ar            (host_bar_ar),
      .bar_host_rvalid        (bar_host_rvalid),
      .host_bar_rready        (host_bar_rready),
      .bar_host_r             (bar_host_r),
      .dma_host_awvalid       (dma_host_awvalid),
      .host_dma_awready       (host_dma_awready),
      .dma_host_aw            (dma_host_aw),
      .dma_host_wvalid        (dma_host_wvalid),
      .host_dma_wready        (host_dma_wready),
      .dma_host_w             (dma_host_w),
      .host_dma_bvalid        (host_dma_bvalid),
      .dma_host_bready        (dma_host_bready),
      .host_dma_b             (host_dma_b),
      .dma_host_arvalid       (dma_host_arvalid),
      .host_dma_arready       (host_dma_arready),
      .dma_host_ar            (dma_host_ar),
      .host_dma_rvalid        (host_dma_rvalid),
      .dma_host_rready        (dma_host_rready),
      .host_dma_r             (host_dma_r),
      .pcie_intr_msix_enable  (pcie_intr_msix_enable),
      .pcie_intr_function_mask(pcie_intr_function_mask),
      .fw_mbx_awvalid         (fw_mbx_awvalid),
      .mbx_fw_awready         (mbx_fw_awready),
      .fw_mbx_aw              (fw_mbx_aw),
      .fw_mbx_wvalid          (fw_mbx_wvalid),
      .mbx_fw_wready          (mbx_fw_wready),
      .fw_mbx_w               (fw_mbx_w),
      .mbx_fw_bvalid          (mbx_fw_bvalid),
      .fw_mbx_bready          (fw_mbx_bready),
      .mbx_fw_bresp           (mbx_fw_bresp),
      .fw_mbx_arvalid         (fw_mbx_arvalid),
      .mbx_fw_arready         (mbx_fw_arready),
      .fw_mbx_ar              (fw_mbx_ar),
      .mbx_fw_rvalid          (mbx_fw_rvalid),
      .fw_mbx_rready          (fw_mbx_rready),
      .mbx_fw_r               (mbx_fw_r),
      .mbx_fw_irq             (mbx_fw_irq),
      .nvme_ftl_cmd_valid     (nvme_ftl_cmd_valid),
      .ftl_nvme_cmd_ready     (ftl_nvme_cmd_ready),
      .nvme_ftl_cmd           (nvme_ftl_cmd),
      .nvme_ftl_grant_valid   (nvme_ftl_grant_valid),
      .ftl_nvme_grant_ready   (ftl_nvme_grant_ready),
      .nvme_ftl_grant         (nvme_ftl_grant),
      .ftl_nvme_rd_post_valid (ftl_nvme_rd_post_valid),
      .nvme_ftl_rd_post_ready (nvme_ftl_rd_post_ready),
      .ftl_nvme_rd_post       (ftl_nvme_rd_post),
      .nvme_ftl_wr_post_valid (nvme_ftl_wr_post_valid),
      .ftl_nvme_wr_post_ready (ftl_nvme_wr_post_ready),
      .nvme_ftl_wr_post       (nvme_ftl_wr_post),
      .ftl_nvme_release_valid (ftl_nvme_release_valid),
      .nvme_ftl_release_ready (nvme_ftl_release_ready),
      .ftl_nvme_release       (ftl_nvme_release),
      .ftl_nvme_cpl_valid     (ftl_nvme_cpl_valid),
      .nvme_ftl_cpl_ready     (nvme_ftl_cpl_ready),
      .ftl_nvme_cpl           (ftl_nvme_cpl),
      .nvme_ftl_abort_req     (nvme_ftl_abort_req),
      .ftl_nvme_abort_ack     (ftl_nvme_abort_ack),
      .ftl_buf_req_valid      (ftl_buf_req_valid),
      .buf_ftl_req_ready      (buf_ftl_req_ready),
      .ftl_buf_req            (ftl_buf_req),
      .buf_ftl_rdata_valid    (buf_ftl_rdata_valid),
      .buf_ftl_rdata          (buf_ftl_rdata)
  );

  // The netlist has its sizes built in, and the RTL run sets the same ones.
`ifdef OKN_GATE_RTL
  defparam u_dut.NUM_IO_QUEUES = 1;
  defparam u_dut.NUM_CMD_TAGS = 16;
  defparam u_dut.NUM_FETCH_TAGS = 4;
  defparam u_dut.NUM_DATA_READ_TAGS = 4;
  defparam u_dut.NUM_GROUPS = 2;
  defparam u_dut.NUM_SLOTS = 8;
  defparam u_dut.NUM_NAMESPACES = 1;
`endif

  // ERRORS
  integer errors = 0;

  task automatic fail(input string message);
    errors = errors + 1;
    $display("ERROR at %0t: %s", $time, message);
  endtask

  // Every process drives inputs on the falling edge and samples one
  // timestep later, so the netlist has settled without delays.
  task automatic settle();
    #1;
  endtask

  // TRANSFER DATA
  function automatic logic [7:0] transfer_byte(input integer index);
    logic [31:0] dword;
    dword = {8'(index / 4 * 7 + 3), 8'(index / 4), 8'(index / 1024), 8'hC3};
    return dword[8*(index%4)+:8];
  endfunction

  // HOST MEMORY
  logic [7:0] host_bytes[HOST_BYTES];

  function automatic integer host_index(input logic [63:0] addr);
    if (addr < HOST_BASE || addr >= HOST_BASE + HOST_BYTES) begin
      return -1;
    end
    return integer'(addr - HOST_BASE);
  endfunction

  task automatic host_store_dword(input integer offset, input logic [31:0] value);
    for (int i = 0; i < 4; i++) begin
      host_bytes[offset+i] = value[8*i+:8];
    end
  endtask

  function automatic logic [31:0] host_dword(input integer offset);
    return {host_bytes[offset+3], host_bytes[offset+2], host_bytes[offset+1], host_bytes[offset]};
  endfunction

  // READ CHANNEL
  localparam int unsigned FIFO_DEPTH = 16;

  axi_ax_t read_fifo[FIFO_DEPTH];
  integer read_wait[FIFO_DEPTH];
  integer read_head = 0;
  integer read_count = 0;
  integer read_beat = 0;
  integer sqe_reads = 0;

  // WRITE CHANNELS
  axi_ax_t write_fifo[FIFO_DEPTH];
  integer write_head = 0;
  integer write_count = 0;
  integer write_beat = 0;
  logic [AXI_ID_W-1:0] b_fifo[FIFO_DEPTH];
  integer b_head = 0;
  integer b_count = 0;

  // Order of write addresses by region
  integer aw_sequence = 0;
  integer last_data_aw = -1;
  integer first_cqe_aw = -1;
  integer last_cqe_aw = -1;
  integer first_msix_aw = -1;
  integer data_writes = 0;
  integer cqe_writes = 0;
  integer msix_writes = 0;
  integer data_bytes_written = 0;
  logic [AXI_ID_W-1:0] data_awid;
  logic [AXI_ID_W-1:0] cqe_awid;
  logic [AXI_ID_W-1:0] msix_awid;

  task automatic host_memory_drive();
    axi_ax_t                  head;
    integer                   base;
    logic    [          63:0] beat_addr;
    logic    [AXI_DATA_W-1:0] beat_data;
    host_dma_arready = read_count < FIFO_DEPTH;
    host_dma_awready = write_count < FIFO_DEPTH;
    host_dma_wready  = write_count > 0;
    host_dma_bvalid  = b_count > 0;
    host_dma_b.id    = b_fifo[b_head];
    host_dma_b.resp  = AXI_RESP_OKAY;
    host_dma_rvalid  = 1'b0;
    host_dma_r       = '0;
    if (read_count > 0 && read_wait[read_head] == 0) begin
      head = read_fifo[read_head];
      beat_addr = {head.addr[63:5], 5'b0} + 64'(32 * read_beat);
      base = host_index(beat_addr);
      host_dma_rvalid = 1'b1;
      host_dma_r.id = head.id;
      host_dma_r.last = read_beat == integer'(head.len);
      if (base < 0) begin
        host_dma_r.resp = AXI_RESP_DECERR;
      end else begin
        for (int i = 0; i < 32; i++) begin
          beat_data[8*i+:8] = host_bytes[base+i];
        end
        host_dma_r.data = beat_data;
      end
    end
  endtask

  task automatic host_memory_sample();
    axi_ax_t aw;
    integer base;
    integer slot;
    logic [63:0] beat_addr;
    logic [AXI_DATA_W-1:0] beat_data;
    logic [AXI_STRB_W-1:0] beat_strb;

    for (int i = 0; i < read_count; i++) begin
      slot = (read_head + i) % FIFO_DEPTH;
      if (read_wait[slot] > 0) begin
        read_wait[slot] = read_wait[slot] - 1;
      end
    end

    // Read address
    if (dma_host_arvalid && host_dma_arready) begin
      slot = (read_head + read_count) % FIFO_DEPTH;
      read_fifo[slot] = dma_host_ar;
      read_wait[slot] = READ_LATENCY;
      read_count = read_count + 1;
      if (host_index(dma_host_ar.addr) < 0) begin
        fail($sformatf("read outside host memory at %h", dma_host_ar.addr));
      end
      if (dma_host_ar.addr[63:12] == (HOST_BASE[63:12] + IO_SQ_OFFSET / 4096)) begin
        sqe_reads = sqe_reads + 1;
      end
    end

    // Read data
    if (host_dma_rvalid && dma_host_rready) begin
      if (host_dma_r.last) begin
        read_head  = (read_head + 1) % FIFO_DEPTH;
        read_count = read_count - 1;
        read_beat  = 0;
      end else begin
        read_beat = read_beat + 1;
      end
    end

    // Write address
    if (dma_host_awvalid && host_dma_awready) begin
      slot = (write_head + write_count) % FIFO_DEPTH;
      write_fifo[slot] = dma_host_aw;
      write_count = write_count + 1;
      base = host_index(dma_host_aw.addr);
      if (base < 0) begin
        fail($sformatf("write outside host memory at %h", dma_host_aw.addr));
      end else if (base >= DATA_OFFSET && base < DATA_OFFSET + 4096) begin
        data_writes = data_writes + 1;
        last_data_aw = aw_sequence;
        data_awid = dma_host_aw.id;
      end else if (base >= IO_CQ_OFFSET && base < IO_CQ_OFFSET + 4096) begin
        cqe_writes = cqe_writes + 1;
        if (first_cqe_aw < 0) begin
          first_cqe_aw = aw_sequence;
        end
        last_cqe_aw = aw_sequence;
        cqe_awid = dma_host_aw.id;
      end else if (base >= MSIX_OFFSET && base < MSIX_OFFSET + 4096) begin
        msix_writes = msix_writes + 1;
        if (first_msix_aw < 0) begin
          first_msix_aw = aw_sequence;
        end
        msix_awid = dma_host_aw.id;
      end else begin
        fail($sformatf("write to an unexpected host address %h", dma_host_aw.addr));
      end
      aw_sequence = aw_sequence + 1;
    end

    // Write data, after its address
    if (dma_host_wvalid && host_dma_wready) begin
      aw = write_fifo[write_head];
      beat_addr = {aw.addr[63:5], 5'b0} + 64'(32 * write_beat);
      base = host_index(beat_addr);
      beat_strb = dma_host_w.strb;
      beat_data = dma_host_w.data;
      for (int i = 0; i < 32; i++) begin
        if (beat_strb[i] && base >= 0) begin
          host_bytes[base+i] = beat_data[8*i+:8];
          if (base + i >= DATA_OFFSET && base + i < DATA_OFFSET + 4096) begin
            data_bytes_written = data_bytes_written + 1;
          end
        end
      end
      if (dma_host_w.last != (write_beat == integer'(aw.len))) begin
        fail($sformatf(
             "WLAST %0d on beat %0d of a burst of %0d", dma_host_w.last, write_beat, aw.len + 1));
      end
      if (dma_host_w.last) begin
        b_fifo[(b_head+b_count)%FIFO_DEPTH] = aw.id;
        b_count = b_count + 1;
        write_head = (write_head + 1) % FIFO_DEPTH;
        write_count = write_count - 1;
        write_beat = 0;
      end else begin
        write_beat = write_beat + 1;
      end
    end

    // Write response
    if (host_dma_bvalid && dma_host_bready) begin
      b_head  = (b_head + 1) % FIFO_DEPTH;
      b_count = b_count - 1;
    end
  endtask

  initial begin
    host_dma_arready = 1'b0;
    host_dma_awready = 1'b0;
    host_dma_wready  = 1'b0;
    host_dma_bvalid  = 1'b0;
    host_dma_b       = '0;
    host_dma_rvalid  = 1'b0;
    host_dma_r       = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      host_memory_drive();
      settle();
      host_memory_sample();
    end
  end

  // FTL MODEL
  // Takes every grant and command, fills one granted slot with the Read
  // data through the media port, posts it and completes the command.
  localparam int unsigned GRANTS_KEPT = 8;

  slot_t    granted_slots[GRANTS_KEPT];
  integer   granted_count = 0;
  ftl_cmd_t ftl_command;
  integer   ftl_commands = 0;

  initial begin
    ftl_nvme_cmd_ready   = 1'b0;
    ftl_nvme_grant_ready = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      ftl_nvme_cmd_ready   = 1'b1;
      ftl_nvme_grant_ready = granted_count < GRANTS_KEPT;
      settle();
      if (nvme_ftl_cmd_valid && ftl_nvme_cmd_ready) begin
        ftl_command  = nvme_ftl_cmd;
        ftl_commands = ftl_commands + 1;
      end
      if (nvme_ftl_grant_valid && ftl_nvme_grant_ready) begin
        granted_slots[granted_count] = nvme_ftl_grant;
        granted_count = granted_count + 1;
      end
    end
  end

  task automatic ftl_play_read();
    slot_t    slot;
    integer   rows;
    integer   base;
    logic     accepted;
    buf_row_t row_data;

    while (ftl_commands == 0 || granted_count == 0) begin
      @(negedge clk);
    end
    slot = granted_slots[0];
    if (ftl_command.opcode != OPC_READ || ftl_command.nsid != 32'd1 ||
        ftl_command.slba != READ_SLBA || ftl_command.nlb != READ_NLB) begin
      fail($sformatf(
           "FTL command opcode %h nsid %0d slba %h nlb %0d",
           ftl_command.opcode,
           ftl_command.nsid,
           ftl_command.slba,
           ftl_command.nlb
           ));
    end

    // Slot fill
    rows = READ_BYTES / 64;
    for (int row = 0; row < rows; row++) begin
      @(negedge clk);
      ftl_buf_req_valid = 1'b1;
      ftl_buf_req.write = 1'b1;
      ftl_buf_req.slot = slot;
      ftl_buf_req.row = row_t'(row);
      ftl_buf_req.dword_en = '1;
      base = 64 * row;
      for (int i = 0; i < 64; i++) begin
        row_data[8*i+:8] = transfer_byte(base + i);
      end
      ftl_buf_req.data = row_data;
      accepted = 1'b0;
      while (!accepted) begin
        settle();
        accepted = buf_ftl_req_ready;
        if (!accepted) begin
          @(negedge clk);
        end
      end
    end
    @(negedge clk);
    ftl_buf_req_valid = 1'b0;

    // Chunk post
    ftl_nvme_rd_post_valid = 1'b1;
    ftl_nvme_rd_post.tag = ftl_command.tag;
    ftl_nvme_rd_post.chunk = '0;
    ftl_nvme_rd_post.slot = slot;
    ftl_nvme_rd_post.bytes = chunk_bytes_t'(READ_BYTES);
    accepted = 1'b0;
    while (!accepted) begin
      settle();
      accepted = nvme_ftl_rd_post_ready;
      @(negedge clk);
    end
    ftl_nvme_rd_post_valid = 1'b0;

    // Completion
    ftl_nvme_cpl_valid = 1'b1;
    ftl_nvme_cpl.tag = ftl_command.tag;
    ftl_nvme_cpl.status = STATUS_SUCCESS;
    accepted = 1'b0;
    while (!accepted) begin
      settle();
      accepted = nvme_ftl_cpl_ready;
      @(negedge clk);
    end
    ftl_nvme_cpl_valid = 1'b0;
  endtask

  // AXI4-LITE MASTERS
  // Port 0 is BAR0, port 1 the firmware mailbox.
  task automatic lite_write(input bit mailbox, input logic [15:0] addr, input logic [31:0] data);
    logic aw_fire;
    logic w_fire;
    logic b_fire;
    @(negedge clk);
    if (mailbox) begin
      fw_mbx_awvalid = 1'b1;
      fw_mbx_aw.addr = addr;
      fw_mbx_wvalid  = 1'b1;
      fw_mbx_w.data  = data;
      fw_mbx_w.strb  = '1;
    end else begin
      host_bar_awvalid = 1'b1;
      host_bar_aw.addr = addr;
      host_bar_wvalid  = 1'b1;
      host_bar_w.data  = data;
      host_bar_w.strb  = '1;
    end
    forever begin
      settle();
      aw_fire = mailbox ? fw_mbx_awvalid && mbx_fw_awready : host_bar_awvalid && bar_host_awready;
      w_fire  = mailbox ? fw_mbx_wvalid && mbx_fw_wready : host_bar_wvalid && bar_host_wready;
      @(negedge clk);
      if (aw_fire) begin
        fw_mbx_awvalid   = fw_mbx_awvalid && !mailbox;
        host_bar_awvalid = host_bar_awvalid && mailbox;
      end
      if (w_fire) begin
        fw_mbx_wvalid   = fw_mbx_wvalid && !mailbox;
        host_bar_wvalid = host_bar_wvalid && mailbox;
      end
      if (mailbox ? !fw_mbx_awvalid && !fw_mbx_wvalid : !host_bar_awvalid && !host_bar_wvalid) begin
        break;
      end
    end

    fw_mbx_bready = mailbox;
    host_bar_bready = !mailbox;
    b_fire = 1'b0;
    while (!b_fire) begin
      settle();
      b_fire = mailbox ? mbx_fw_bvalid : bar_host_bvalid;
      if (b_fire && (mailbox ? mbx_fw_bresp : bar_host_bresp) != AXI_RESP_OKAY) begin
        fail($sformatf(
             "write of %h to offset %h answered %0d",
             data,
             addr,
             mailbox ? mbx_fw_bresp : bar_host_bresp
             ));
      end
      @(negedge clk);
    end
    fw_mbx_bready   = 1'b0;
    host_bar_bready = 1'b0;
  endtask

  task automatic lite_read(input bit mailbox, input logic [15:0] addr, output logic [31:0] data);
    logic ar_fire;
    logic r_fire;
    @(negedge clk);
    if (mailbox) begin
      fw_mbx_arvalid = 1'b1;
      fw_mbx_ar.addr = addr;
    end else begin
      host_bar_arvalid = 1'b1;
      host_bar_ar.addr = addr;
    end
    ar_fire = 1'b0;
    while (!ar_fire) begin
      settle();
      ar_fire = mailbox ? mbx_fw_arready : bar_host_arready;
      @(negedge clk);
    end
    fw_mbx_arvalid = 1'b0;
    host_bar_arvalid = 1'b0;

    fw_mbx_rready = mailbox;
    host_bar_rready = !mailbox;
    r_fire = 1'b0;
    while (!r_fire) begin
      settle();
      r_fire = mailbox ? mbx_fw_rvalid : bar_host_rvalid;
      data   = mailbox ? mbx_fw_r.data : bar_host_r.data;
      @(negedge clk);
    end
    fw_mbx_rready   = 1'b0;
    host_bar_rready = 1'b0;
  endtask

  // RESET OUTPUT CHECK
  // While rst_n is low every valid and ready output must be low.
  task automatic check_reset_outputs();
    logic [31:0] outputs;
    outputs = {
      bar_host_awready,
      bar_host_wready,
      bar_host_bvalid,
      bar_host_arready,
      bar_host_rvalid,
      dma_host_awvalid,
      dma_host_wvalid,
      dma_host_arvalid,
      mbx_fw_awready,
      mbx_fw_wready,
      mbx_fw_bvalid,
      mbx_fw_arready,
      mbx_fw_rvalid,
      nvme_ftl_cmd_valid,
      nvme_ftl_grant_valid,
      nvme_ftl_rd_post_ready,
      nvme_ftl_wr_post_valid,
      nvme_ftl_release_ready,
      nvme_ftl_cpl_ready,
      buf_ftl_req_ready,
      buf_ftl_rdata_valid,
      11'b0
    };
    if (outputs !== '0) begin
      fail($sformatf("valid or ready outputs %b in reset", outputs));
    end
  endtask

  // TEST
  logic      [31:0] read_value;
  nvme_sqe_t        sqe;
  nvme_cqe_t        cqe;
  integer           cycles;
  integer           index;
  integer           mismatches;

  initial begin
    host_bar_awvalid        = 1'b0;
    host_bar_aw             = '0;
    host_bar_wvalid         = 1'b0;
    host_bar_w              = '0;
    host_bar_bready         = 1'b0;
    host_bar_arvalid        = 1'b0;
    host_bar_ar             = '0;
    host_bar_rready         = 1'b0;
    fw_mbx_awvalid          = 1'b0;
    fw_mbx_aw               = '0;
    fw_mbx_wvalid           = 1'b0;
    fw_mbx_w                = '0;
    fw_mbx_bready           = 1'b0;
    fw_mbx_arvalid          = 1'b0;
    fw_mbx_ar               = '0;
    fw_mbx_rready           = 1'b0;
    pcie_intr_msix_enable   = 1'b1;
    pcie_intr_function_mask = 1'b0;
    ftl_nvme_rd_post_valid  = 1'b0;
    ftl_nvme_rd_post        = '0;
    ftl_nvme_wr_post_ready  = 1'b1;
    ftl_nvme_release_valid  = 1'b0;
    ftl_nvme_release        = '0;
    ftl_nvme_cpl_valid      = 1'b0;
    ftl_nvme_cpl            = '0;
    ftl_nvme_abort_ack      = 1'b0;
    ftl_buf_req_valid       = 1'b0;
    ftl_buf_req             = '0;
    for (int i = 0; i < HOST_BYTES; i++) begin
      host_bytes[i] = GUARD_BYTE;
    end

    // Reset from unknown state
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_reset_outputs();
    end
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Controller enable
    lite_write(1'b0, BAR_AQA, 32'h000F_000F);
    lite_write(1'b0, BAR_ASQ, HOST_BASE[31:0] + ASQ_OFFSET);
    lite_write(1'b0, BAR_ASQ + 16'd4, HOST_BASE[63:32]);
    lite_write(1'b0, BAR_ACQ, HOST_BASE[31:0] + ACQ_OFFSET);
    lite_write(1'b0, BAR_ACQ + 16'd4, HOST_BASE[63:32]);
    lite_write(1'b0, BAR_CC, (32'd4 << 20) | (32'd6 << 16) | 32'd1);
    cycles = 0;
    read_value = '0;
    while (read_value[0] !== 1'b1 && cycles < 200) begin
      lite_read(1'b0, BAR_CSTS, read_value);
      cycles = cycles + 1;
    end
    if (read_value[1:0] !== 2'b01) begin
      fail($sformatf("CSTS %h after CC.EN", read_value));
    end

    // Namespace 1 and the I/O queue pair
    lite_write(1'b1, MBX_NS_SEL, 32'd0);
    lite_write(1'b1, MBX_NS_SIZE_LO, 32'h0000_1000);
    lite_write(1'b1, MBX_NS_SIZE_HI, 32'd0);
    lite_write(1'b1, MBX_NS_ATTR, 32'd1);

    lite_write(1'b1, MBX_Q_QID, IO_QID);
    lite_write(1'b1, MBX_Q_BASE_LO, HOST_BASE[31:0] + IO_CQ_OFFSET);
    lite_write(1'b1, MBX_Q_BASE_HI, HOST_BASE[63:32]);
    lite_write(1'b1, MBX_Q_SIZE, QUEUE_ENTRIES - 1);
    lite_write(1'b1, MBX_Q_ATTR, (32'(IO_VECTOR) << 24) | 32'h4);
    lite_write(1'b1, MBX_Q_CMD, 32'h100);

    lite_write(1'b1, MBX_Q_BASE_LO, HOST_BASE[31:0] + IO_SQ_OFFSET);
    lite_write(1'b1, MBX_Q_BASE_HI, HOST_BASE[63:32]);
    lite_write(1'b1, MBX_Q_SIZE, QUEUE_ENTRIES - 1);
    lite_write(1'b1, MBX_Q_ATTR, (32'(IO_QID) << 8) | 32'd2);
    lite_write(1'b1, MBX_Q_CMD, 32'h000);

    // MSI-X vector of the CQ
    lite_write(1'b0, BAR_MSIX_TABLE + 16'(16 * IO_VECTOR), HOST_BASE[31:0] + MSIX_OFFSET);
    lite_write(1'b0, BAR_MSIX_TABLE + 16'(16 * IO_VECTOR + 4), HOST_BASE[63:32]);
    lite_write(1'b0, BAR_MSIX_TABLE + 16'(16 * IO_VECTOR + 8), MSIX_DATA);
    lite_write(1'b0, BAR_MSIX_TABLE + 16'(16 * IO_VECTOR + 12), 32'd0);

    // Read command in SQ entry 0
    sqe        = '0;
    sqe.opcode = OPC_READ;
    sqe.cid    = READ_CID;
    sqe.nsid   = 32'd1;
    sqe.prp1   = HOST_BASE + DATA_OFFSET + PRP1_OFFSET;
    sqe.cdw10  = READ_SLBA[31:0];
    sqe.cdw11  = READ_SLBA[63:32];
    sqe.cdw12  = 32'(READ_NLB);
    for (int i = 0; i < 16; i++) begin
      host_store_dword(IO_SQ_OFFSET + 4 * i, sqe[32*i+:32]);
    end
    lite_write(1'b0, BAR_DOORBELL + 16'(8 * IO_QID), 32'd1);

    // FTL side of the Read
    ftl_play_read();

    // CQE and message
    cycles = 0;
    while ((cqe_writes == 0 || msix_writes == 0 || b_count != 0 || write_count != 0) &&
           cycles < TIMEOUT_CYCLES) begin
      @(negedge clk);
      cycles = cycles + 1;
    end
    repeat (20) @(negedge clk);

    // CHECKS
    if (sqe_reads != 1) begin
      fail($sformatf("%0d SQE reads instead of one", sqe_reads));
    end
    if (ftl_commands != 1) begin
      fail($sformatf("%0d FTL commands instead of one", ftl_commands));
    end

    mismatches = 0;
    for (int i = 0; i < 4096; i++) begin
      index = i - integer'(PRP1_OFFSET);
      if (index >= 0 && index < integer'(READ_BYTES)) begin
        if (host_bytes[DATA_OFFSET+i] !== transfer_byte(index)) begin
          mismatches = mismatches + 1;
        end
      end else if (host_bytes[DATA_OFFSET+i] !== GUARD_BYTE) begin
        mismatches = mismatches + 1;
      end
    end
    if (mismatches != 0 || data_bytes_written != READ_BYTES) begin
      fail($sformatf("data page: %0d bytes wrong, %0d bytes written", mismatches, data_bytes_written
           ));
    end

    for (int i = 0; i < 4; i++) begin
      cqe[32*i+:32] = host_dword(IO_CQ_OFFSET + 4 * i);
    end
    if (cqe_writes != 1 || cqe.cid != READ_CID || cqe.sqid != 16'(IO_QID) || cqe.sqhd != 16'd1 ||
        cqe.phase != 1'b1 || cqe.status != STATUS_SUCCESS || cqe.dw0 != 32'd0) begin
      fail($sformatf(
           "%0d CQE writes, CQE cid %h sqid %0d sqhd %0d phase %b status %h dw0 %h",
           cqe_writes,
           cqe.cid,
           cqe.sqid,
           cqe.sqhd,
           cqe.phase,
           cqe.status,
           cqe.dw0
           ));
    end
    if (host_dword(IO_CQ_OFFSET + 16) !== {4{GUARD_BYTE}}) begin
      fail("CQ entry 1 was written");
    end

    if (msix_writes != 1 || host_dword(
            MSIX_OFFSET
        ) !== MSIX_DATA || host_dword(
            MSIX_OFFSET + 4
        ) !== {4{GUARD_BYTE}}) begin
      fail($sformatf("%0d MSI-X writes, message dword %h", msix_writes, host_dword(MSIX_OFFSET)));
    end

    if (data_writes == 0 || last_data_aw > first_cqe_aw || last_cqe_aw > first_msix_aw) begin
      fail($sformatf(
           "write order: last data AW %0d, CQE AW %0d, MSI-X AW %0d",
           last_data_aw,
           first_cqe_aw,
           first_msix_aw
           ));
    end
    if (cqe_awid != data_awid || msix_awid != data_awid) begin
      fail($sformatf("AWIDs: data %h, CQE %h, MSI-X %h", data_awid, cqe_awid, msix_awid));
    end

    lite_read(1'b0, BAR_CSTS, read_value);
    if (read_value[1:0] !== 2'b01) begin
      fail($sformatf("CSTS %h after the Read", read_value));
    end

    // Host consumes the CQE
    lite_write(1'b0, BAR_DOORBELL + 16'(8 * IO_QID + 4), 32'd1);
    repeat (10) @(negedge clk);

    $display(
        "data writes %0d, CQE at AW %0d, MSI-X at AW %0d, last B %0d cycles after the FTL completion",
        data_writes, first_cqe_aw, first_msix_aw, cycles);
    if (errors == 0) begin
      $display("TEST PASS gate_read");
    end else begin
      $display("TEST FAIL gate_read: %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (4 * TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAIL gate_read: watchdog, FTL commands %0d, grants %0d, CQE writes %0d",
             ftl_commands, granted_count, cqe_writes);
    $finish;
  end

endmodule
