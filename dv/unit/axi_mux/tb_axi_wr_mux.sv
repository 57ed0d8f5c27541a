// Unit testbench of the host memory write port.
module tb_axi_wr_mux;
  import okn_pkg::*;

  localparam int unsigned NUM_SOURCES = 3;  // 0 data mover, 1 completion, 2 interrupts
  localparam int unsigned WRITES_PER_SOURCE = 600;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned NUM_IDS = 16;
  localparam int unsigned RECORDS_PER_ID = 64;

  typedef struct {
    int          source;
    int          seq;
    logic [63:0] addr;
    int          len;
    int          awid;
    int          tag;
  } write_t;

  logic                       clk;
  logic                       rst_n;
  logic                       ctrl_all_quiesce;

  logic     [NUM_SOURCES-1:0] src_req_valid;
  logic     [NUM_SOURCES-1:0] src_req_ready;
  wr_req_t                    src_req          [NUM_SOURCES];
  logic     [NUM_SOURCES-1:0] src_beat_valid;
  logic     [NUM_SOURCES-1:0] src_beat_ready;
  wr_beat_t                   src_beat         [NUM_SOURCES];
  logic     [NUM_SOURCES-1:0] rsp_valid;
  wr_rsp_t                    rsp              [NUM_SOURCES];

  logic                       dma_host_awvalid;
  logic                       host_dma_awready;
  axi_ax_t                    dma_host_aw;
  logic                       dma_host_wvalid;
  logic                       host_dma_wready;
  axi_w_t                     dma_host_w;
  logic                       host_dma_bvalid;
  logic                       dma_host_bready;
  axi_b_t                     host_dma_b;
  logic                       wr_ctrl_idle;

  string                      failure;
  int                         cycle;

  okn_axi_wr_mux dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_quiesce     (ctrl_all_quiesce),
      .dm_wr_req_valid      (src_req_valid[0]),
      .wr_dm_req_ready      (src_req_ready[0]),
      .dm_wr_req            (src_req[0]),
      .dm_wr_beat_valid     (src_beat_valid[0]),
      .wr_dm_beat_ready     (src_beat_ready[0]),
      .dm_wr_beat           (src_beat[0]),
      .cpl_wr_req_valid     (src_req_valid[1]),
      .wr_cpl_req_ready     (src_req_ready[1]),
      .cpl_wr_req           (src_req[1]),
      .cpl_wr_beat_valid    (src_beat_valid[1]),
      .wr_cpl_beat_ready    (src_beat_ready[1]),
      .cpl_wr_beat          (src_beat[1]),
      .intr_wr_req_valid    (src_req_valid[2]),
      .wr_intr_req_ready    (src_req_ready[2]),
      .intr_wr_req          (src_req[2]),
      .intr_wr_beat_valid   (src_beat_valid[2]),
      .wr_intr_beat_ready   (src_beat_ready[2]),
      .intr_wr_beat         (src_beat[2]),
      .wr_cpl_data_rsp_valid(rsp_valid[0]),
      .wr_cpl_data_rsp      (rsp[0]),
      .wr_cpl_cqe_rsp_valid (rsp_valid[1]),
      .wr_cpl_cqe_rsp       (rsp[1]),
      .wr_intr_rsp_valid    (rsp_valid[2]),
      .wr_intr_rsp          (rsp[2]),
      .dma_host_awvalid     (dma_host_awvalid),
      .host_dma_awready     (host_dma_awready),
      .dma_host_aw          (dma_host_aw),
      .dma_host_wvalid      (dma_host_wvalid),
      .host_dma_wready      (host_dma_wready),
      .dma_host_w           (dma_host_w),
      .host_dma_bvalid      (host_dma_bvalid),
      .dma_host_bready      (dma_host_bready),
      .host_dma_b           (host_dma_b),
      .wr_ctrl_idle         (wr_ctrl_idle)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  function automatic void fail(input string reason);
    if (failure == "") failure = reason;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input int source, input int seq,
                                                      input int beat);
    logic [31:0] word;
    word = {8'(source), 12'(seq), 12'(beat)};
    return {
      word ^ 32'h1111_1111,
      word,
      word ^ 32'hffff_0000,
      ~word,
      word,
      word,
      word ^ 32'h0f0f_0f0f,
      word
    };
  endfunction

  function automatic logic [AXI_STRB_W-1:0] beat_strb(input int source, input int seq,
                                                      input int beat);
    return {16'(seq * 7 + beat), 16'(source * 3 + beat + 1)};
  endfunction

  // REFERENCE MODEL
  // Writes in the order the mux accepted them, which is the order AW and W must leave in.
  write_t accepted_q         [          $];
  write_t owed_q             [NUM_SOURCES] [$];
  int     issued             [NUM_SOURCES];
  int     batch_target;
  int     responded          [NUM_SOURCES];
  int     source_seq         [NUM_SOURCES];
  int     port_id_outstanding[    NUM_IDS];
  int     max_id_outstanding;
  int     discarded;

  // SOURCE MODELS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    int beat_index;

    always @(posedge clk) begin
      if (!rst_n) begin
        // writes in flight at a reset are abandoned with it
        src_req_valid[s] <= 1'b0;
        owed_q[s].delete();
        responded[s] = issued[s];
      end else begin
        if (src_req_valid[s] && src_req_ready[s]) begin
          automatic write_t w;
          w.source = s;
          w.seq = source_seq[s];
          w.addr = src_req[s].addr;
          w.len = int'(src_req[s].len);
          w.awid = int'(src_req[s].awid);
          w.tag = int'(src_req[s].tag);
          accepted_q.push_back(w);
          owed_q[s].push_back(w);
          source_seq[s]++;
          issued[s]++;
          src_req_valid[s] <= 1'b0;
        end
        if ((!src_req_valid[s] || src_req_ready[s])
            && (issued[s] + int'(src_req_valid[s] && src_req_ready[s]) < batch_target)
            && ($urandom % 3 == 0)) begin
          src_req[s].addr  <= {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_FFF0;
          src_req[s].len   <= (s == 0) ? 8'($urandom % 6) : 8'd0;
          // The data mover crowds four IDs so their records fill up.
          src_req[s].awid  <= (s == 0) ? awid_t'($urandom % 4) : awid_t'($urandom % NUM_IDS);
          src_req[s].tag   <= cmd_tag_t'($urandom);
          src_req_valid[s] <= 1'b1;
        end
      end
    end

    // Beats of accepted writes in order, with gaps.
    always @(posedge clk) begin
      if (!rst_n) begin
        src_beat_valid[s] <= 1'b0;
        beat_index = 0;
      end else begin
        if (src_beat_valid[s] && src_beat_ready[s]) begin
          if (beat_index == owed_q[s][0].len) begin
            void'(owed_q[s].pop_front());
            beat_index = 0;
          end else begin
            beat_index++;
          end
          src_beat_valid[s] <= 1'b0;
        end
        if ((!src_beat_valid[s] || src_beat_ready[s]) && owed_q[s].size() > 0
            && ($urandom % 4 != 0)) begin
          src_beat[s].data  <= beat_data(s, owed_q[s][0].seq, beat_index);
          src_beat[s].strb  <= beat_strb(s, owed_q[s][0].seq, beat_index);
          src_beat[s].last  <= (beat_index == owed_q[s][0].len);
          src_beat_valid[s] <= 1'b1;
        end
      end
    end
  end

  logic quiesce_q;
  logic quiesce_q2;
  always @(posedge clk) begin
    quiesce_q  <= ctrl_all_quiesce;
    quiesce_q2 <= quiesce_q;
  end

  // ARBITRATION AND QUIESCE CHECKS
  // The mux picks from requests it saw in the cycle before, so a request is never taken in the
  // cycle it first appears, and priority holds among requests that have waited a cycle.
  logic [NUM_SOURCES-1:0] waiting_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      if (quiesce_q && |(src_req_valid & src_req_ready))
        fail("write request accepted after the first cycle of quiesce");
      for (int s = 0; s < NUM_SOURCES; s++)
      if (src_req_valid[s] && src_req_ready[s] && !waiting_q[s])
        fail($sformatf("source %0d taken in the cycle its request appeared", s));
      if (src_req_valid[1] && src_req_ready[1] && waiting_q[2]
          && port_id_outstanding[src_req[2].awid] + 8 < RECORDS_PER_ID)
        fail("completion accepted over an interrupt request");
      waiting_q <= src_req_valid & ~src_req_ready;
    end
  end

  // HOST MEMORY MODEL
  write_t w_order_q [      $];
  write_t all_q     [      $];
  write_t b_wait_q  [NUM_IDS] [$];
  write_t b_expect_q[      $];
  int     w_beat;
  int     aw_done;
  int     w_done;
  int     b_ready;
  bit     b_hold;
  int     b_sent;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (src_req_valid[s] && src_req_ready[s]) begin
          automatic write_t w;
          w.source = s;
          w.seq = source_seq[s];
          w.addr = src_req[s].addr;
          w.len = int'(src_req[s].len);
          w.awid = int'(src_req[s].awid);
          w.tag = int'(src_req[s].tag);
          w_order_q.push_back(w);
          all_q.push_back(w);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      host_dma_awready <= 1'b0;
      host_dma_wready  <= 1'b0;
      host_dma_bvalid  <= 1'b0;
      w_beat  = 0;
      aw_done = 0;
      w_done  = 0;
      b_ready = 0;
      accepted_q.delete();
      w_order_q.delete();
      all_q.delete();
      b_expect_q.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        b_wait_q[id].delete();
        port_id_outstanding[id] = 0;
      end
    end else begin
      // AW in acceptance order
      if (dma_host_awvalid && host_dma_awready) begin
        automatic write_t w;
        if (accepted_q.size() == 0) fail("AW on the port with no accepted write");
        else begin
          w = accepted_q.pop_front();
          if (dma_host_aw.addr != w.addr || int'(dma_host_aw.len) != w.len
              || dma_host_aw.id != AXI_ID_W'(w.awid))
            fail($sformatf("AW out of order or wrong: source %0d seq %0d", w.source, w.seq));
          if (dma_host_aw.size != AXI_SIZE_32B || dma_host_aw.burst != AXI_BURST_INCR
              || dma_host_aw.cache != 4'b0011)
            fail("AW attributes wrong");
          port_id_outstanding[w.awid]++;
          if (port_id_outstanding[w.awid] > max_id_outstanding)
            max_id_outstanding = port_id_outstanding[w.awid];
          if (port_id_outstanding[w.awid] > RECORDS_PER_ID)
            fail("more writes on one ID than it has records");
          aw_done++;
        end
      end
      host_dma_awready <= ($urandom % 4 != 0);

      // W in AW order, with beats allowed ahead of their AW as AXI4 permits
      if (dma_host_wvalid && host_dma_wready) begin
        if (w_order_q.size() == 0) fail("W beat with no write owed");
        else begin
          automatic write_t w = w_order_q[0];
          if (dma_host_w.data != beat_data(
                  w.source, w.seq, w_beat
              ) || dma_host_w.strb != beat_strb(
                  w.source, w.seq, w_beat
              ))
            fail($sformatf("W beat wrong: source %0d seq %0d beat %0d", w.source, w.seq, w_beat));
          if (dma_host_w.last != (w_beat == w.len)) fail("W last flag wrong");
          if (w_beat == w.len) begin
            void'(w_order_q.pop_front());
            w_done++;
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      host_dma_wready <= ($urandom % 4 != 0);

      // A write may get its B once its AW and its last W beat are both on the port.
      while (b_ready < aw_done && b_ready < w_done) begin
        b_wait_q[all_q[0].awid].push_back(all_q[0]);
        void'(all_q.pop_front());
        b_ready++;
      end

      // B per ID in order, IDs interleaved at random
      host_dma_bvalid <= 1'b0;
      if (!b_hold && ($urandom % 3 != 0)) begin
        automatic int start = $urandom % NUM_IDS;
        for (int k = 0; k < NUM_IDS; k++) begin
          automatic int id = (start + k) % NUM_IDS;
          if (b_wait_q[id].size() > 0) begin
            automatic write_t w = b_wait_q[id].pop_front();
            automatic logic [1:0] resp = ($urandom % 8 == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
            host_dma_bvalid <= 1'b1;
            host_dma_b.id   <= AXI_ID_W'(id);
            host_dma_b.resp <= resp;
            // len carries the expected resp from here on
            w.len = int'(resp);
            b_expect_q.push_back(w);
            port_id_outstanding[id]--;
            b_sent++;
            break;
          end
        end
      end
    end
  end

  // B ROUTING CHECK

  always @(posedge clk) begin
    if (rst_n) begin
      if (|rsp_valid) begin
        if (b_expect_q.size() == 0) fail("B response with none expected");
        else begin
          automatic write_t w = b_expect_q.pop_front();
          if (!rsp_valid[w.source] || $countones(rsp_valid) != 1)
            fail($sformatf("B routed to the wrong source, expected %0d", w.source));
          else if (int'(rsp[w.source].tag) != w.tag || int'(rsp[w.source].resp) != w.len)
            fail($sformatf("B tag or resp wrong for source %0d", w.source));
          else if (rsp[w.source].discard != quiesce_q2) fail("B discard flag wrong");
          if (rsp[w.source].discard) discarded++;
          responded[w.source]++;
        end
      end
    end
  end

  task automatic wait_batch();
    wait (failure != "" || (responded[0] == batch_target && responded[1] == batch_target
          && responded[2] == batch_target));
    repeat (3) @(posedge clk);
  endtask

  // STIMULUS
  initial begin
    batch_target = WRITES_PER_SOURCE;
    failure = "";
    cycle = 0;
    rst_n = 1'b0;
    ctrl_all_quiesce = 1'b0;
    b_hold = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Hold every B long enough for the crowded IDs to run out of records.
    repeat (300) @(posedge clk);
    b_hold = 1'b1;
    repeat (3000) @(posedge clk);
    b_hold = 1'b0;

    repeat (500) @(posedge clk);
    ctrl_all_quiesce <= 1'b1;
    repeat (300) @(posedge clk);
    ctrl_all_quiesce <= 1'b0;

    wait_batch();
    if (failure == "" && !wr_ctrl_idle) fail("wr_ctrl_idle low after every write completed");
    if (failure == "" && max_id_outstanding < RECORDS_PER_ID)
      fail($sformatf("record limit never reached (max %0d)", max_id_outstanding));
    if (failure == "" && discarded == 0) fail("no B delivered during quiesce");

    // After a reset in mid-traffic the port must come out idle and carry a fresh batch.
    batch_target += WRITES_PER_SOURCE / 2;
    repeat (300) @(posedge clk);
    if (dut.outstanding_q == 0) fail("no write outstanding when reset was applied");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!wr_ctrl_idle || dma_host_awvalid || dma_host_wvalid)
      fail("port not idle in the first cycle after reset");
    batch_target = 0;
    for (int s = 0; s < NUM_SOURCES; s++)
    if (issued[s] + WRITES_PER_SOURCE / 2 > batch_target)
      batch_target = issued[s] + WRITES_PER_SOURCE / 2;
    wait_batch();
    if (failure == "" && !wr_ctrl_idle) fail("wr_ctrl_idle low after the batch behind the reset");

    if (failure == "") begin
      $display("MEASURE axi_wr_mux writes=%0d max_per_id=%0d discarded=%0d cycles=%0d", b_sent,
               max_id_outstanding, discarded, cycle);
      $display("TEST PASS axi_wr_mux");
    end else begin
      $display("TEST FAIL axi_wr_mux: %s", failure);
    end
    $finish;
  end

endmodule
