// Unit testbench of the host memory read port.
module tb_axi_rd_mux;
  import okn_pkg::*;

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned REQUESTS_PER_SOURCE = 400;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NUM_IDS = 256;

  logic                      clk;
  logic                      rst_n;
  logic                      ctrl_all_quiesce;

  logic    [NUM_SOURCES-1:0] src_req_valid;
  logic    [NUM_SOURCES-1:0] src_req_ready;
  rd_req_t                   src_req          [NUM_SOURCES];
  logic    [NUM_SOURCES-1:0] src_rsp_valid;
  logic    [NUM_SOURCES-1:0] src_rsp_ready;
  rd_rsp_t                   src_rsp          [NUM_SOURCES];

  logic                      dma_host_arvalid;
  logic                      host_dma_arready;
  axi_ax_t                   dma_host_ar;
  logic                      host_dma_rvalid;
  logic                      dma_host_rready;
  axi_r_t                    host_dma_r;
  logic                      rd_ctrl_idle;

  string                     failure;
  int                        cycle;

  okn_axi_rd_mux dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_all_quiesce  (ctrl_all_quiesce),
      .fetch_rd_req_valid(src_req_valid[0]),
      .rd_fetch_req_ready(src_req_ready[0]),
      .fetch_rd_req      (src_req[0]),
      .rd_fetch_rsp_valid(src_rsp_valid[0]),
      .fetch_rd_rsp_ready(src_rsp_ready[0]),
      .rd_fetch_rsp      (src_rsp[0]),
      .prp_rd_req_valid  (src_req_valid[1]),
      .rd_prp_req_ready  (src_req_ready[1]),
      .prp_rd_req        (src_req[1]),
      .rd_prp_rsp_valid  (src_rsp_valid[1]),
      .prp_rd_rsp_ready  (src_rsp_ready[1]),
      .rd_prp_rsp        (src_rsp[1]),
      .dm_rd_req_valid   (src_req_valid[2]),
      .rd_dm_req_ready   (src_req_ready[2]),
      .dm_rd_req         (src_req[2]),
      .rd_dm_rsp_valid   (src_rsp_valid[2]),
      .dm_rd_rsp_ready   (src_rsp_ready[2]),
      .rd_dm_rsp         (src_rsp[2]),
      .dma_host_arvalid  (dma_host_arvalid),
      .host_dma_arready  (host_dma_arready),
      .dma_host_ar       (dma_host_ar),
      .host_dma_rvalid   (host_dma_rvalid),
      .dma_host_rready   (dma_host_rready),
      .host_dma_r        (host_dma_r),
      .rd_ctrl_idle      (rd_ctrl_idle)
  );

  // CLOCK, RESET, WATCHDOG
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES && failure == "") failure = "watchdog expired";
  end

  function automatic void fail(input string reason);
    if (failure == "") failure = reason;
  endfunction

  // Expected beat data, an independent function of ID, address and beat.
  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [7:0] id, input logic [63:0] addr,
                                                      input int beat);
    logic [31:0] word;
    word = {id, 8'h5a, 16'(beat)} ^ addr[31:0] ^ addr[63:32];
    return {8{word}};
  endfunction

  // SOURCE MODELS
  bit [NUM_SOURCES-1:0][63:0] tag_busy;
  logic [63:0] tag_addr[NUM_SOURCES][64];
  int tag_len[NUM_SOURCES][64];
  int tag_beat[NUM_SOURCES][64];
  int issued[NUM_SOURCES];
  int completed[NUM_SOURCES];
  int batch_target;
  int discarded_beats;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    always @(posedge clk) begin
      if (!rst_n) begin
        // reads in flight at a reset are abandoned with it
        src_req_valid[s] <= 1'b0;
        tag_busy[s]  = '0;
        completed[s] = issued[s];
      end else begin
        if (src_req_valid[s] && src_req_ready[s]) begin
          tag_busy[s][src_req[s].tag] = 1'b1;
          tag_addr[s][src_req[s].tag] = src_req[s].addr;
          tag_len[s][src_req[s].tag]  = int'(src_req[s].len);
          tag_beat[s][src_req[s].tag] = 0;
          issued[s]++;
          src_req_valid[s] <= 1'b0;
        end
        if ((!src_req_valid[s] || src_req_ready[s]) && issued[s] + int'(src_req_valid[s] && src_req_ready[s]) < batch_target
            && ($urandom % 4 == 0)) begin
          automatic int tag = $urandom % 64;
          if (!tag_busy[s][tag] && !(src_req_valid[s] && src_req[s].tag == rd_tag_t'(tag))) begin
            src_req[s].tag   <= rd_tag_t'(tag);
            src_req[s].addr  <= {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_FFE0;
            src_req[s].len   <= 8'($urandom % 4);
            src_req_valid[s] <= 1'b1;
          end
        end
      end
    end

    // Fetch and PRP take every beat, and the data mover stalls now and then.
    if (s == 2) begin : g_stall
      always @(posedge clk) src_rsp_ready[s] <= ($urandom % 3 != 0);
    end else begin : g_ready
      assign src_rsp_ready[s] = 1'b1;
    end

    always @(posedge clk) begin
      if (rst_n && src_rsp_valid[s] && src_rsp_ready[s]) begin
        automatic int tag = int'(src_rsp[s].tag);
        automatic logic [7:0] id = {2'(s), 6'(tag)};
        if (!tag_busy[s][tag]) fail($sformatf("source %0d got a beat for idle tag %0d", s, tag));
        else begin
          if (src_rsp[s].data != beat_data(id, tag_addr[s][tag], tag_beat[s][tag]))
            fail($sformatf("source %0d tag %0d beat %0d data mismatch", s, tag, tag_beat[s][tag]));
          if (src_rsp[s].last != (tag_beat[s][tag] == tag_len[s][tag]))
            fail($sformatf("source %0d tag %0d last flag wrong", s, tag));
          if (src_rsp[s].discard != ctrl_all_quiesce)
            fail($sformatf("source %0d discard flag does not follow quiesce", s));
          if (src_rsp[s].discard) discarded_beats++;
          tag_beat[s][tag]++;
          if (src_rsp[s].last) begin
            tag_busy[s][tag] = 1'b0;
            completed[s]++;
          end
        end
      end
    end
  end

  // ORDER AND QUIESCE CHECKS
  // Each source's reads must reach AR in the order they were accepted, and a fetch accepted in
  // one cycle must be on AR in the next unless AR was stalled.
  int accepted_tags[NUM_SOURCES][$];
  bit fetch_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) accepted_tags[s].delete();
      fetch_due <= 1'b0;
    end else begin
      if (dma_host_arvalid && host_dma_arready) begin
        automatic int s = int'(dma_host_ar.id[7:6]);
        if (s < NUM_SOURCES) begin
          if (accepted_tags[s].size() == 0)
            fail($sformatf("source %0d AR with nothing accepted", s));
          else if (accepted_tags[s].pop_front() != int'(dma_host_ar.id[5:0]))
            fail($sformatf("source %0d AR out of acceptance order", s));
        end
      end
      if (fetch_due && !(dma_host_arvalid && dma_host_ar.id[7:6] == 2'd0))
        fail("fetch request not on AR in the cycle after its acceptance");
      fetch_due <= src_req_valid[0] && src_req_ready[0] && !dma_host_arvalid;
      for (int s = 0; s < NUM_SOURCES; s++)
      if (src_req_valid[s] && src_req_ready[s]) accepted_tags[s].push_back(int'(src_req[s].tag));
      if (ctrl_all_quiesce && |(src_req_valid & src_req_ready))
        fail("request accepted during quiesce");
    end
  end

  // HOST MEMORY MODEL
  bit host_busy[NUM_IDS];
  logic [63:0] host_addr[NUM_IDS];
  int host_len[NUM_IDS];
  int host_beat[NUM_IDS];
  int host_active;
  int ar_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_dma_arready <= 1'b0;
      host_dma_rvalid  <= 1'b0;
      for (int id = 0; id < NUM_IDS; id++) host_busy[id] = 1'b0;
      host_active = 0;
    end else begin
      if (dma_host_arvalid && host_dma_arready) begin
        automatic int id = int'(dma_host_ar.id);
        if (host_busy[id]) fail($sformatf("ARID %0d reused while outstanding", id));
        if (dma_host_ar.size != AXI_SIZE_32B || dma_host_ar.burst != AXI_BURST_INCR
            || dma_host_ar.cache != 4'b0011 || dma_host_ar.prot != 3'b000)
          fail("AR attributes wrong");
        if (dma_host_ar.id[7:6] == 2'd3) fail("AR carries an unused source code");
        host_busy[id] = 1'b1;
        host_addr[id] = dma_host_ar.addr;
        host_len[id]  = int'(dma_host_ar.len);
        host_beat[id] = 0;
        host_active++;
        ar_count++;
      end
      host_dma_arready <= ($urandom % 4 != 0);

      if (host_dma_rvalid && dma_host_rready) begin
        automatic int id = int'(host_dma_r.id);
        host_beat[id]++;
        if (host_dma_r.last) begin
          host_busy[id] = 1'b0;
          host_active--;
        end
        host_dma_rvalid <= 1'b0;
      end
      // A new beat from a random outstanding ID, interleaved between IDs.
      if ((!host_dma_rvalid || dma_host_rready) && host_active > 0 && ($urandom % 5 != 0)) begin
        automatic int start = $urandom % NUM_IDS;
        for (int k = 0; k < NUM_IDS; k++) begin
          automatic int id = (start + k) % NUM_IDS;
          if (host_busy[id] && !(host_dma_rvalid && dma_host_rready && int'(host_dma_r.id) == id
              && host_dma_r.last)) begin
            host_dma_r.id   <= 8'(id);
            host_dma_r.data <= beat_data(8'(id), host_addr[id], host_beat[id]);
            host_dma_r.resp <= AXI_RESP_OKAY;
            host_dma_r.last <= (host_beat[id] == host_len[id]);
            host_dma_rvalid <= 1'b1;
            break;
          end
        end
      end
    end
  end

  task automatic wait_batch();
    wait (failure != "" || (completed[0] == batch_target && completed[1] == batch_target
          && completed[2] == batch_target));
    repeat (3) @(posedge clk);
  endtask

  // STIMULUS
  initial begin
    batch_target = REQUESTS_PER_SOURCE;
    failure = "";
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_quiesce = 1'b0;
    src_req_valid = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Quiesce twice in mid-traffic.
    repeat (800) @(posedge clk);
    ctrl_all_quiesce <= 1'b1;
    repeat (200) @(posedge clk);
    ctrl_all_quiesce <= 1'b0;
    repeat (800) @(posedge clk);
    ctrl_all_quiesce <= 1'b1;
    repeat (150) @(posedge clk);
    ctrl_all_quiesce <= 1'b0;

    wait_batch();
    if (failure == "" && !rd_ctrl_idle) fail("rd_ctrl_idle low after every read completed");
    if (failure == "" && discarded_beats == 0) fail("no beat was delivered during quiesce");

    // After a reset in mid-traffic the port must come out idle and carry a fresh batch.
    batch_target += REQUESTS_PER_SOURCE / 2;
    repeat (300) @(posedge clk);
    if (dut.outstanding_q == 0) fail("no read outstanding when reset was applied");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!rd_ctrl_idle || dma_host_arvalid) fail("port not idle in the first cycle after reset");
    batch_target = REQUESTS_PER_SOURCE / 2 + ((issued[0] > issued[1]) ? issued[0] : issued[1]);
    if (issued[2] + REQUESTS_PER_SOURCE / 2 > batch_target)
      batch_target = issued[2] + REQUESTS_PER_SOURCE / 2;
    wait_batch();
    if (failure == "" && !rd_ctrl_idle) fail("rd_ctrl_idle low after the batch behind the reset");

    if (failure == "") begin
      $display("MEASURE axi_rd_mux reads=%0d discarded_beats=%0d cycles=%0d", ar_count,
               discarded_beats, cycle);
      $display("TEST PASS axi_rd_mux");
    end else begin
      $display("TEST FAIL axi_rd_mux: %s", failure);
    end
    $finish;
  end

endmodule
