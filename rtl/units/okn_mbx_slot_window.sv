// Firmware mailbox slot window: one staging buffer access per SLOT_DATA access.
module okn_mbx_slot_window
  import okn_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // FIRMWARE ACCESS
    input  slot_t                 row_slot,
    input  row_t                  row_row,
    input  logic  [NUM_SLOTS-1:0] slot_held,
    input  logic  [NUM_SLOTS-1:0] slot_in_task,
    output logic                  slot_window_ok,
    input  logic                  wr_slot_wait,
    input  logic  [          3:0] wr_dword,
    input  logic  [         31:0] wr_data,
    input  logic                  rd_slot_wait,
    output logic                  win_wr_fire,
    output logic                  win_rd_fire,

    // STAGING BUFFER
    output logic       mbx_buf_win_req_valid,
    input  logic       buf_mbx_win_req_ready,
    output media_req_t mbx_buf_win_req
);

  // REQUEST REGISTER
  // It holds a request stable until the buffer takes it. A write is loaded first when both
  // channels ask in one cycle. The clear empties it, because firmware holds no slot after the
  // clear, and the access still waiting is refused.
  logic       win_req_valid_q;
  media_req_t win_req_q;
  logic       win_load_wr;
  logic       win_load_rd;
  logic       win_fire;

  assign slot_window_ok = slot_held[row_slot] && !slot_in_task[row_slot] && !ctrl_all_clear;
  assign win_load_wr = wr_slot_wait && !win_req_valid_q;
  assign win_load_rd = rd_slot_wait && !win_req_valid_q && !win_load_wr;
  assign win_fire = win_req_valid_q && buf_mbx_win_req_ready;
  assign win_wr_fire = win_fire && win_req_q.write;
  assign win_rd_fire = win_fire && !win_req_q.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_req_valid_q <= 1'b0;
    end else if (ctrl_all_clear) begin
      win_req_valid_q <= 1'b0;
    end else if (win_load_wr || win_load_rd) begin
      win_req_valid_q <= 1'b1;
    end else if (win_fire) begin
      win_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (win_load_wr || win_load_rd) begin
      win_req_q.write    <= win_load_wr;
      win_req_q.slot     <= row_slot;
      win_req_q.row      <= row_row;
      win_req_q.dword_en <= win_load_wr ? lane_mask_t'(1) << wr_dword : '0;
      win_req_q.data     <= {BUF_LANES{wr_data}};
    end
  end

  assign mbx_buf_win_req_valid = win_req_valid_q;
  assign mbx_buf_win_req = win_req_q;

endmodule
