// MSI-X table, pending bits, per-vector aggregation and message writes.
module okn_intr
  import okn_pkg::*;
#(
    parameter int unsigned NUM_VECTORS = 129
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,
    input logic pcie_intr_msix_enable,
    input logic pcie_intr_function_mask,

    // BAR0 TABLE AND PBA ACCESS
    input  logic                bar_intr_req_valid,
    output logic                intr_bar_req_ready,
    input  msix_access_t        bar_intr_req,
    output logic                intr_bar_rdata_valid,
    output logic         [31:0] intr_bar_rdata,

    // CQE EVENTS AND AGGREGATION SETTINGS
    input logic            cpl_intr_cqe_valid,
    input vec_t            cpl_intr_cqe_vector,
    input logic            mbx_intr_vec_cfg_valid,
    input vec_cfg_t        mbx_intr_vec_cfg,
    input logic     [31:0] mbx_intr_tick,

    // MESSAGE WRITE
    output logic     intr_wr_req_valid,
    input  logic     wr_intr_req_ready,
    output wr_req_t  intr_wr_req,
    output logic     intr_wr_beat_valid,
    input  logic     wr_intr_beat_ready,
    output wr_beat_t intr_wr_beat,
    input  logic     wr_intr_rsp_valid,
    // Only the response code of a message write matters here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_rsp_t  wr_intr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic intr_ctrl_fatal
);

  localparam int unsigned VEC_IDX_W = (NUM_VECTORS > 1) ? $clog2(NUM_VECTORS) : 1;
  localparam int unsigned PBA_DWORDS = (NUM_VECTORS + 31) / 32;
  localparam int unsigned PBA_BITS = PBA_DWORDS * 32;
  localparam int unsigned SEND_CNT_W = $clog2(NUM_VECTORS + 3);
  localparam int unsigned DWORD_LANES = AXI_DATA_W / 32;
  localparam int unsigned LANE_W = $clog2(DWORD_LANES);

  typedef logic [VEC_IDX_W-1:0] vec_idx_t;

  typedef enum logic [2:0] {
    EV_CQE    = 3'd0,
    EV_SEND   = 3'd1,
    EV_BAR    = 3'd2,
    EV_EXPIRE = 3'd3,
    EV_SCAN   = 3'd4
  } event_kind_e;

  typedef struct packed {
    logic [31:0] data;
    logic [31:0] addr_high;
    logic [31:0] addr_low;
  } msix_entry_t;

  typedef struct packed {
    vec_t        vector;
    logic [63:0] addr;
    logic [31:0] data;
  } message_t;

  // TABLE, MASK AND PENDING STATE
  logic         [NUM_VECTORS-1:0] mask_q;
  logic         [   PBA_BITS-1:0] pba_q;
  logic         [NUM_VECTORS-1:0] written_q;
  logic         [NUM_VECTORS-1:0] queued_q;
  logic                           sent_q;
  vec_idx_t                       sent_vector_q;
  msix_entry_t                    entry_read;
  msix_entry_t                    entry_current;
  msix_entry_t                    entry_write;
  logic                           entry_write_en;
  logic                           bypass_valid_q;
  vec_idx_t                       bypass_vector_q;
  msix_entry_t                    bypass_entry_q;

  // AGGREGATION STATE
  logic         [            7:0] threshold_q       [NUM_VECTORS];
  logic         [            7:0] time_q            [NUM_VECTORS];
  logic         [            7:0] count_q           [NUM_VECTORS];
  logic         [            7:0] timer_q           [NUM_VECTORS];
  logic         [NUM_VECTORS-1:0] armed_q;
  logic         [NUM_VECTORS-1:0] expired;
  logic                           expire_any;
  vec_idx_t                       expire_vector;
  logic                           vec_cfg_valid_q;
  vec_cfg_t                       vec_cfg_q;
  logic         [           31:0] tick_period_q;
  logic         [           31:0] tick_count_q;
  logic                           tick;
  logic                           tick_q;

  // GLOBAL UNMASK SCAN
  logic                           open_q;
  logic                           open_now;
  logic                           scan_active_q;
  vec_idx_t                       scan_vector_q;
  logic                           scan_issue;

  // EVENT SELECT
  logic                           send_valid;
  vec_t                           send_vector;
  logic                           send_pop;
  logic                           send_push;
  vec_t                           send_push_vector;
  // A vector is queued at most once, so these are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           send_push_ready;
  logic         [ SEND_CNT_W-1:0] send_count;
  logic         [            1:0] out_count;
  logic         [            1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           other_valid;
  event_kind_e                    other_kind;
  vec_idx_t                       other_vector;
  logic                           event_valid;
  event_kind_e                    event_kind;
  vec_idx_t                       event_vector;
  vec_idx_t                       bar_vector;
  logic                           bar_held_q;
  msix_access_t                   bar_held_req_q;
  logic                           bar_issue;

  // DECISION STAGE
  logic                           event_valid_s1;
  event_kind_e                    event_kind_s1;
  vec_idx_t                       event_vector_s1;
  msix_access_t                   bar_s1;
  logic                           bar_in_table;
  logic                           bar_control_write;
  logic                           new_mask;
  logic                           mask_now;
  logic                           blocked;
  logic                           coalesced;
  logic                           want_fire;
  logic                           want_send;
  logic                           covered;
  logic                           to_pending;
  logic                           to_output;
  logic                           to_send_queue;
  logic                           arm_timer;
  logic                           count_up;
  logic                           disarm;
  logic                           clear_queued;
  message_t                       message;
  logic         [           31:0] read_data;
  logic         [           31:0] dword_merged;
  logic         [           31:0] dword_old;

  // OUTPUT
  logic                           out_valid;
  message_t                       out_head;
  logic                           out_push_ready;
  logic                           aw_fire;
  wr_beat_t                       beat_push;
  logic                           beat_push_ready;
  logic         [     LANE_W-1:0] lane;

  function automatic logic [31:0] merge_bytes(input logic [31:0] old_value,
                                              input logic [31:0] new_value,
                                              input logic [AXIL_STRB_W-1:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      merged[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // AGGREGATION SETTINGS
  // The settings are registered before the vector decode, because the decode fans out to every
  // vector and would not fit behind the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_cfg_valid_q <= 1'b0;
    end else begin
      vec_cfg_valid_q <= mbx_intr_vec_cfg_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_cfg_q <= '0;
    end else if (mbx_intr_vec_cfg_valid) begin
      vec_cfg_q <= mbx_intr_vec_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        threshold_q[v] <= '0;
        time_q[v]      <= '0;
      end
    end else if (vec_cfg_valid_q && (int'(vec_cfg_q.vector) < NUM_VECTORS)) begin
      threshold_q[vec_idx_t'(vec_cfg_q.vector)] <= vec_cfg_q.threshold;
      time_q[vec_idx_t'(vec_cfg_q.vector)]      <= vec_cfg_q.time_ticks;
    end
  end

  // AGGREGATION TICK
  // A tick of 0 or 1 cycles counts every cycle. The period flop resets to all ones so that no
  // tick comes before it holds the mailbox value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_period_q <= '1;
    end else begin
      tick_period_q <= mbx_intr_tick;
    end
  end

  assign tick = (tick_count_q >= tick_period_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= 32'd1;
      tick_q       <= 1'b0;
    end else if (ctrl_all_clear) begin
      tick_count_q <= 32'd1;
      tick_q       <= 1'b0;
    end else begin
      tick_count_q <= tick ? 32'd1 : tick_count_q + 1'b1;
      tick_q       <= tick;
    end
  end

  // An armed vector whose time was set to 0 expires at once.
  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_expired
    assign expired[v] = armed_q[v] && (timer_q[v] >= time_q[v]);
  end

  // EXPIRY PICK
  // The lowest expired vector comes from a tree of pairs, which keeps the path to the table read
  // address short. A node at level k holds the low k bits of its pick, and the pair adds one.
  localparam int unsigned PICK_LEVELS = VEC_IDX_W;
  localparam int unsigned PICK_LEAVES = 1 << PICK_LEVELS;

  logic     [PICK_LEAVES-1:0] pick_valid[PICK_LEVELS+1];
  vec_idx_t [PICK_LEAVES-1:0] pick_index[PICK_LEVELS+1];

  for (genvar leaf = 0; leaf < PICK_LEAVES; leaf++) begin : g_pick_leaf
    if (leaf < NUM_VECTORS) begin : g_vector
      assign pick_valid[0][leaf] = expired[leaf];
    end else begin : g_pad
      assign pick_valid[0][leaf] = 1'b0;
    end
  end

  for (genvar level = 0; level < PICK_LEVELS; level++) begin : g_pick_level
    for (genvar node = 0; node < PICK_LEAVES; node++) begin : g_node
      if (node < (PICK_LEAVES >> (level + 1))) begin : g_pair
        logic left;

        assign left = pick_valid[level][2*node];
        assign pick_valid[level+1][node] = left || pick_valid[level][2*node+1];
        if (level == 0) begin : g_first
          assign pick_index[level+1][node] = vec_idx_t'(!left);
        end else begin : g_upper
          assign pick_index[level+1][node] = vec_idx_t'({
            !left,
            left ? pick_index[level][2*node][level-1:0] : pick_index[level][2*node+1][level-1:0]
          });
        end
      end else begin : g_empty
        assign pick_valid[level+1][node] = 1'b0;
        assign pick_index[level+1][node] = '0;
      end
    end
  end

  assign expire_any    = pick_valid[PICK_LEVELS][0];
  assign expire_vector = pick_index[PICK_LEVELS][0];

  // GLOBAL UNMASK SCAN
  // Clearing the function mask or setting MSI-X enable walks every vector once for pending bits.
  assign open_now = pcie_intr_msix_enable && !pcie_intr_function_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      scan_active_q <= 1'b0;
      scan_vector_q <= '0;
    end else if (ctrl_all_clear) begin
      open_q        <= open_now;
      scan_active_q <= 1'b0;
      scan_vector_q <= '0;
    end else begin
      open_q <= open_now;
      if (open_now && !open_q) begin
        scan_active_q <= 1'b1;
        scan_vector_q <= '0;
      end else if (scan_issue) begin
        scan_active_q <= (scan_vector_q != vec_idx_t'(NUM_VECTORS - 1));
        scan_vector_q <= scan_vector_q + 1'b1;
      end
    end
  end

  // BAR REQUEST HOLD
  // A BAR access waits here for a free event slot, so its ready depends on this flop only.
  assign intr_bar_req_ready = !bar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_held_q <= 1'b0;
    end else if (bar_issue || !bar_held_q) begin
      bar_held_q <= !bar_held_q && bar_intr_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bar_intr_req_valid && intr_bar_req_ready) begin
      bar_held_req_q <= bar_intr_req;
    end
  end

  // EVENT SELECT
  assign bar_vector = vec_idx_t'(bar_held_req_q.offset[11:4]);
  assign send_pop = send_valid && !cpl_intr_cqe_valid;
  assign bar_issue = bar_held_q && !cpl_intr_cqe_valid && !send_valid;
  assign scan_issue = scan_active_q && !cpl_intr_cqe_valid && !send_valid && !bar_held_q
      && !expire_any;

  // The CQE takes the table read through the last mux only, because it arrives late.
  always_comb begin
    other_valid  = 1'b1;
    other_kind   = EV_SCAN;
    other_vector = scan_vector_q;
    if (send_valid) begin
      other_kind   = EV_SEND;
      other_vector = vec_idx_t'(send_vector);
    end else if (bar_held_q) begin
      other_kind   = EV_BAR;
      other_vector = bar_vector;
    end else if (expire_any) begin
      other_kind   = EV_EXPIRE;
      other_vector = expire_vector;
    end else if (!scan_active_q) begin
      other_valid = 1'b0;
    end
  end

  assign event_valid  = cpl_intr_cqe_valid || other_valid;
  assign event_kind   = cpl_intr_cqe_valid ? EV_CQE : other_kind;
  assign event_vector = cpl_intr_cqe_valid ? vec_idx_t'(cpl_intr_cqe_vector) : other_vector;

  okn_ram_1r1w #(
      .WIDTH($bits(msix_entry_t)),
      .DEPTH(NUM_VECTORS)
  ) u_table_ram (
      .clk    (clk),
      .wr_en  (entry_write_en),
      .wr_addr(event_vector_s1),
      .wr_data(entry_write),
      .rd_en  (event_valid),
      .rd_addr(event_vector),
      .rd_data(entry_read)
  );

  // A BAR access goes on through a clear, because the BAR slave waits for its read data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      event_valid_s1 <= event_valid && (event_kind == EV_BAR);
    end else begin
      event_valid_s1 <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      event_kind_s1   <= event_kind;
      event_vector_s1 <= event_vector;
      bar_s1          <= bar_held_req_q;
    end
  end

  // DECISION STAGE
  // Mask, pending bit, aggregation and message for a vector are decided here and nowhere else.
  assign entry_current = (bypass_valid_q && (bypass_vector_q == event_vector_s1)) ? bypass_entry_q
      : (written_q[event_vector_s1] ? entry_read : '0);

  assign bar_in_table = !bar_s1.pba && (int'(bar_s1.offset[11:4]) < NUM_VECTORS);
  assign bar_control_write = event_valid_s1 && (event_kind_s1 == EV_BAR) && bar_s1.write
      && bar_in_table && (bar_s1.offset[3:2] == 2'd3) && bar_s1.strb[0];
  assign new_mask = bar_s1.wdata[0];
  assign mask_now = bar_control_write ? new_mask : mask_q[event_vector_s1];
  assign blocked = mask_now || pcie_intr_function_mask || !pcie_intr_msix_enable;
  assign coalesced = (event_vector_s1 != '0) && (time_q[event_vector_s1] != '0);

  // A CQE is decided two cycles after its AW, so one decided in the cycle after its vector's
  // message AW came ahead of that message. The queued mark is held for that cycle to cover it.
  assign covered = queued_q[event_vector_s1];

  // Every fire clears the count and the timer, because its message covers every CQE before it.
  always_comb begin
    want_fire = 1'b0;
    want_send = 1'b0;
    arm_timer = 1'b0;
    count_up  = 1'b0;
    if (event_valid_s1) begin
      case (event_kind_s1)
        EV_CQE: begin
          if (!coalesced || (count_q[event_vector_s1] >= threshold_q[event_vector_s1])) begin
            want_fire = 1'b1;
          end else if (!covered) begin
            count_up  = 1'b1;
            arm_timer = !armed_q[event_vector_s1];
          end
        end
        EV_SEND:   want_send = 1'b1;
        EV_EXPIRE: want_fire = expired[event_vector_s1];
        EV_SCAN:   want_fire = pba_q[event_vector_s1];
        default:   want_fire = bar_control_write && !new_mask && pba_q[event_vector_s1];
      endcase
    end
  end

  assign disarm = want_fire;

  // A covered fire sets no pending bit either, or the vector would signal twice.
  assign to_pending = ((want_fire && !covered) || want_send) && blocked;
  assign to_output = !blocked && out_push_ready && (want_send || (want_fire && !covered));
  assign to_send_queue = !blocked && !out_push_ready && (want_send || (want_fire && !covered));
  assign clear_queued = want_send && blocked;

  assign message.vector = vec_t'(event_vector_s1);
  assign message.addr = {entry_current.addr_high, entry_current.addr_low};
  assign message.data = entry_current.data;

  assign send_push = to_send_queue;
  assign send_push_vector = vec_t'(event_vector_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
      pba_q  <= '0;
    end else if (event_valid_s1) begin
      if (bar_control_write) begin
        mask_q[event_vector_s1] <= new_mask;
      end
      if (to_pending) begin
        pba_q[event_vector_s1] <= 1'b1;
      end else if (to_output || to_send_queue) begin
        pba_q[event_vector_s1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (ctrl_all_clear) begin
      queued_q <= '0;
    end else begin
      if (sent_q) begin
        queued_q[sent_vector_q] <= 1'b0;
      end
      if ((to_output || to_send_queue) && !want_send) begin
        queued_q[event_vector_s1] <= 1'b1;
      end
      if (clear_queued) begin
        queued_q[event_vector_s1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= aw_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      sent_vector_q <= vec_idx_t'(out_head.vector);
    end
  end

  // AGGREGATION COUNTS AND TIMERS
  for (genvar v = 0; v < NUM_VECTORS; v++) begin : g_timer
    logic here;

    assign here = event_valid_s1 && (event_vector_s1 == vec_idx_t'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[v] <= '0;
        timer_q[v] <= '0;
        armed_q[v] <= 1'b0;
      end else if (ctrl_all_clear) begin
        count_q[v] <= '0;
        timer_q[v] <= '0;
        armed_q[v] <= 1'b0;
      end else if (here && (disarm || count_up)) begin
        count_q[v] <= disarm ? '0 : count_q[v] + 1'b1;
        if (disarm || arm_timer) begin
          timer_q[v] <= '0;
          armed_q[v] <= !disarm;
        end
      end else if (tick_q && armed_q[v] && (timer_q[v] != '1)) begin
        timer_q[v] <= timer_q[v] + 1'b1;
      end
    end
  end

  // TABLE WRITES
  always_comb begin
    case (bar_s1.offset[3:2])
      2'd0: dword_old = entry_current.addr_low;
      2'd1: dword_old = entry_current.addr_high;
      default: dword_old = entry_current.data;
    endcase
    dword_merged = merge_bytes(dword_old, bar_s1.wdata, bar_s1.strb);
    entry_write  = entry_current;
    case (bar_s1.offset[3:2])
      2'd0: entry_write.addr_low = dword_merged;
      2'd1: entry_write.addr_high = dword_merged;
      default: entry_write.data = dword_merged;
    endcase
  end

  assign entry_write_en = event_valid_s1 && (event_kind_s1 == EV_BAR) && bar_s1.write
      && bar_in_table && (bar_s1.offset[3:2] != 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= '0;
      bypass_valid_q <= 1'b0;
    end else begin
      if (entry_write_en) begin
        written_q[event_vector_s1] <= 1'b1;
      end
      bypass_valid_q <= entry_write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write_en) begin
      bypass_vector_q <= event_vector_s1;
      bypass_entry_q  <= entry_write;
    end
  end

  // TABLE AND PBA READS
  always_comb begin
    read_data = '0;
    if (bar_s1.pba) begin
      if (int'(bar_s1.offset[11:2]) < PBA_DWORDS) begin
        read_data = pba_q[bar_s1.offset[11:2]*32+:32];
      end
    end else if (bar_in_table) begin
      case (bar_s1.offset[3:2])
        2'd0: read_data = entry_current.addr_low;
        2'd1: read_data = entry_current.addr_high;
        2'd2: read_data = entry_current.data;
        default: read_data = {31'd0, mask_q[event_vector_s1]};
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intr_bar_rdata_valid <= 1'b0;
    end else begin
      intr_bar_rdata_valid <= event_valid_s1 && (event_kind_s1 == EV_BAR) && !bar_s1.write;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid_s1 && (event_kind_s1 == EV_BAR) && !bar_s1.write) begin
      intr_bar_rdata <= read_data;
    end
  end

  // MESSAGES WAITING FOR THE OUTPUT
  okn_fifo_ram #(
      .WIDTH(VEC_W),
      .DEPTH(NUM_VECTORS)
  ) u_send_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(send_push),
      .push_ready(send_push_ready),
      .push_data (send_push_vector),
      .pop_valid (send_valid),
      .pop_ready (send_pop),
      .pop_data  (send_vector),
      .count     (send_count)
  );

  // OUTPUT
  okn_fifo #(
      .WIDTH($bits(message_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(to_output),
      .push_ready(out_push_ready),
      .push_data (message),
      .pop_valid (out_valid),
      .pop_ready (aw_fire),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign intr_wr_req_valid = out_valid && beat_push_ready;
  assign aw_fire = intr_wr_req_valid && wr_intr_req_ready;
  assign intr_wr_req.addr = out_head.addr;
  assign intr_wr_req.len = '0;
  assign intr_wr_req.awid = out_head.vector[AWID_W-1:0];
  assign intr_wr_req.tag = cmd_tag_t'(out_head.vector);

  assign lane = out_head.addr[2+:LANE_W];

  always_comb begin
    beat_push.data = '0;
    beat_push.strb = '0;
    beat_push.last = 1'b1;
    beat_push.data[lane*32+:32] = out_head.data;
    beat_push.strb[lane*4+:4] = 4'hF;
  end

  okn_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(2)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(aw_fire),
      .push_ready(beat_push_ready),
      .push_data (beat_push),
      .pop_valid (intr_wr_beat_valid),
      .pop_ready (wr_intr_beat_ready),
      .pop_data  (intr_wr_beat),
      .count     (beat_count)
  );

  // WRITE ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intr_ctrl_fatal <= 1'b0;
    end else begin
      intr_ctrl_fatal <= wr_intr_rsp_valid && wr_intr_rsp.resp[1] && !wr_intr_rsp.discard;
    end
  end

endmodule
