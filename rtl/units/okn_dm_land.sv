// Write data landing: pairs R beats per read tag and writes host-aligned 64-byte windows to the buffer.
module okn_dm_land
  import okn_pkg::*;
#(
    parameter int unsigned NUM_DATA_READ_TAGS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // read record, written when the read is issued
    input logic                           rec_wr_offer,
    input logic                           rd_dm_req_ready,
    input rd_tag_t                        rec_wr_rtag,
    input cmd_tag_t                       rec_wr_cmd_tag,
    input slot_t                          rec_wr_slot_first,
    input slot_t                          rec_wr_slot_next,
    input logic                           rec_wr_cross,
    input logic signed [SLOT_DWORD_W+1:0] rec_wr_window_dword,
    input logic        [             3:0] rec_wr_first_dword,
    input logic        [             3:0] rec_wr_last_dword,
    input logic                           rec_wr_odd_start,

    input  logic    rd_dm_rsp_valid,
    output logic    dm_rd_rsp_ready,
    input  rd_rsp_t rd_dm_rsp,

    output logic          buf_req_valid,
    input  logic          buf_req_ready,
    output buf_host_req_t buf_req,

    // the last window of a read is in the buffer
    output logic  land_valid,
    output slot_t land_slot_first,
    output slot_t land_slot_next,
    output logic  land_cross,

    output logic     err_valid,
    output cmd_tag_t err_tag,

    output logic    rtag_free_valid,
    output rd_tag_t rtag_free
);

  localparam int unsigned RTAG_IDX_W = $clog2(NUM_DATA_READ_TAGS);
  localparam int unsigned LAND_DEPTH = 4;
  localparam int unsigned LAND_CNT_W = $clog2(LAND_DEPTH + 1);
  localparam int unsigned BEAT_CNT_W = 5;
  localparam int unsigned HALF_LANES = BUF_LANES / 2;
  localparam int unsigned WINDOW_DWORD_W = SLOT_DWORD_W + 2;

  typedef struct packed {
    cmd_tag_t                         tag;
    slot_t                            slot_first;
    slot_t                            slot_next;
    logic                             crossing;
    logic signed [WINDOW_DWORD_W-1:0] window_dword;  // may start before the slot
    logic [3:0]                       first_dword;
    logic [3:0]                       last_dword;
  } read_rec_t;

  typedef struct packed {
    buf_host_req_t req;
    logic          last;
    slot_t         slot_first;
    slot_t         slot_next;
    logic          crossing;
  } land_entry_t;

  // PER-TAG BEAT STATE
  logic [NUM_DATA_READ_TAGS-1:0][BEAT_CNT_W-1:0] beat_count_q;
  logic [NUM_DATA_READ_TAGS-1:0] odd_start_q;  // first beat is the upper half of its window
  logic [NUM_DATA_READ_TAGS-1:0] error_q;  // an earlier beat of the read failed
  logic rec_wr_valid;
  read_rec_t rec_wr;
  logic beat_error;

  assign rec_wr_valid        = rec_wr_offer && rd_dm_req_ready;
  assign rec_wr.tag          = rec_wr_cmd_tag;
  assign rec_wr.slot_first   = rec_wr_slot_first;
  assign rec_wr.slot_next    = rec_wr_slot_next;
  assign rec_wr.crossing     = rec_wr_cross;
  assign rec_wr.window_dword = rec_wr_window_dword;
  assign rec_wr.first_dword  = rec_wr_first_dword;
  assign rec_wr.last_dword   = rec_wr_last_dword;

  // STAGE 0: PAIR OR PASS
  logic                  rsp_fire;
  logic [RTAG_IDX_W-1:0] rtag;
  logic [BEAT_CNT_W-1:0] beat;
  logic                  upper;
  logic                  store;
  logic                  emit;
  logic                  partner;
  logic [BEAT_CNT_W-1:0] window_idx;
  logic [LAND_CNT_W-1:0] land_count;

  assign dm_rd_rsp_ready = land_count <= LAND_CNT_W'(LAND_DEPTH - 2);
  assign rsp_fire = rd_dm_rsp_valid && dm_rd_rsp_ready;
  assign rtag = rd_dm_rsp.tag[RTAG_IDX_W-1:0];
  assign beat = beat_count_q[rtag];
  assign upper = odd_start_q[rtag] ^ beat[0];
  assign store = rsp_fire && !upper && !rd_dm_rsp.last && !rd_dm_rsp.discard;
  assign emit = rsp_fire && (upper || rd_dm_rsp.last);
  assign partner = upper && (beat != '0);
  assign window_idx = (beat + BEAT_CNT_W'(odd_start_q[rtag])) >> 1;
  assign beat_error = error_q[rtag] || rd_dm_rsp.resp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      odd_start_q  <= '0;
      error_q      <= '0;
    end else if (ctrl_all_clear) begin
      beat_count_q <= '0;
      odd_start_q  <= '0;
      error_q      <= '0;
    end else begin
      if (rec_wr_valid) odd_start_q[rec_wr_rtag[RTAG_IDX_W-1:0]] <= rec_wr_odd_start;
      if (rsp_fire) begin
        beat_count_q[rtag] <= rd_dm_rsp.last ? '0 : beat + 1'b1;
        error_q[rtag] <= !rd_dm_rsp.last && beat_error;
      end
    end
  end

  // PAIR AND RECORD RAMS
  logic      [AXI_DATA_W-1:0] pair_rdata;
  read_rec_t                  rec_rdata;

  okn_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(NUM_DATA_READ_TAGS)
  ) u_pair_ram (
      .clk    (clk),
      .wr_en  (store),
      .wr_addr(rtag),
      .wr_data(rd_dm_rsp.data),
      .rd_en  (emit && partner),
      .rd_addr(rtag),
      .rd_data(pair_rdata)
  );

  okn_ram_1r1w #(
      .WIDTH($bits(read_rec_t)),
      .DEPTH(NUM_DATA_READ_TAGS)
  ) u_rec_ram (
      .clk    (clk),
      .wr_en  (rec_wr_valid),
      .wr_addr(rec_wr_rtag[RTAG_IDX_W-1:0]),
      .wr_data(rec_wr),
      .rd_en  (emit),
      .rd_addr(rtag),
      .rd_data(rec_rdata)
  );

  // STAGE 1: WINDOW
  logic                     emit_s1;
  logic                     upper_s1;
  logic                     partner_s1;
  logic                     last_s1;
  logic                     discard_s1;
  logic                     error_s1;
  rd_tag_t                  tag_s1;
  logic    [BEAT_CNT_W-1:0] window_idx_s1;
  logic    [AXI_DATA_W-1:0] data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s1 <= 1'b0;
    end else if (ctrl_all_clear) begin
      emit_s1 <= 1'b0;
    end else begin
      if (emit || emit_s1) emit_s1 <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      upper_s1 <= upper;
      partner_s1 <= partner;
      last_s1 <= rd_dm_rsp.last;
      discard_s1 <= rd_dm_rsp.discard;
      error_s1 <= beat_error;
      tag_s1 <= rd_dm_rsp.tag;
      window_idx_s1 <= window_idx;
      data_s1 <= rd_dm_rsp.data;
    end
  end

  // Window placement. The first window of a transfer can start before the slot, and then
  // its leading dwords are disabled and the rest lands in row 0 of the same slot.
  logic signed [WINDOW_DWORD_W-1:0] dword_abs;
  land_entry_t                      entry;
  logic                             entry_push;

  assign dword_abs = rec_rdata.window_dword + WINDOW_DWORD_W'({window_idx_s1, 4'd0});

  always_comb begin
    entry = '0;
    entry.req.write = 1'b1;
    entry.req.dword = dword_abs[SLOT_DWORD_W-1:0];
    if (dword_abs < 0) begin
      entry.req.slot_first = rec_rdata.slot_first;
      entry.req.slot_next  = rec_rdata.slot_first;
    end else if (dword_abs < WINDOW_DWORD_W'(PAGE_BYTES / 4)) begin
      entry.req.slot_first = rec_rdata.slot_first;
      entry.req.slot_next  = rec_rdata.slot_next;
    end else begin
      entry.req.slot_first = rec_rdata.slot_next;
      entry.req.slot_next  = rec_rdata.slot_next;
    end
    for (int i = 0; i < BUF_LANES; i++) begin
      entry.req.dword_en[i] = ((window_idx_s1 != '0) || (4'(i) >= rec_rdata.first_dword)) &&
          (!last_s1 || (4'(i) <= rec_rdata.last_dword)) &&
          (upper_s1 ? (partner_s1 || i >= HALF_LANES) : (i < HALF_LANES));
    end
    entry.req.data = upper_s1 ? {data_s1, pair_rdata} : {{AXI_DATA_W{1'b0}}, data_s1};
    entry.last = last_s1;
    entry.slot_first = rec_rdata.slot_first;
    entry.slot_next = rec_rdata.slot_next;
    entry.crossing = rec_rdata.crossing;
  end

  assign entry_push = emit_s1 && !discard_s1;
  assign err_valid = emit_s1 && last_s1 && !discard_s1 && error_s1;
  assign err_tag = rec_rdata.tag;
  assign rtag_free_valid = emit_s1 && last_s1;
  assign rtag_free = tag_s1;

  // LANDING FIFO
  // The R channel is held back early enough that the FIFO always has room, and the checker
  // watches its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        land_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        land_head_valid;
  land_entry_t land_head;

  okn_fifo #(
      .WIDTH($bits(land_entry_t)),
      .DEPTH(LAND_DEPTH)
  ) u_land_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl_all_clear),
      .push_valid(entry_push),
      .push_ready(land_push_ready),
      .push_data (entry),
      .pop_valid (land_head_valid),
      .pop_ready (buf_req_ready),
      .pop_data  (land_head),
      .count     (land_count)
  );

  assign buf_req_valid = land_head_valid;
  assign buf_req = land_head.req;
  assign land_valid = land_head_valid && buf_req_ready && land_head.last;
  assign land_slot_first = land_head.slot_first;
  assign land_slot_next = land_head.slot_next;
  assign land_cross = land_head.crossing;

endmodule
