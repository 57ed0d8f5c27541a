// Firmware mailbox read channel and the SQE window port it shares with the task engine.
module okn_mbx_read
  import okn_pkg::*;
  import okn_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_clear,

    // MAILBOX READ CHANNEL
    input  logic     fw_mbx_arvalid,
    output logic     mbx_fw_arready,
    input  axil_ax_t fw_mbx_ar,
    output logic     mbx_fw_rvalid,
    input  logic     fw_mbx_rready,
    output axil_r_t  mbx_fw_r,

    // DECODED READ
    output logic rd_accept,
    output mbx_reg_t rd_reg,
    input logic [31:0] reg_read_data,
    output logic rd_alloc,  // SLOT_ALLOC read takes its slot this cycle
    output logic rd_slot_wait,  // SLOT_DATA read waits for the slot window
    input logic slot_window_ok,
    input logic win_rd_fire,
    input logic buf_mbx_win_rdata_valid,
    input buf_row_t buf_mbx_win_rdata,
    input logic [CMD_TAG_W:0] arb_mbx_stat_inflight,
    input logic buf_mbx_fw_alloc_ready,
    input slot_t buf_mbx_fw_alloc_slot,

    // SQE WINDOW
    input  cmd_tag_t        win_tag_next,
    input  logic            task_sqe_valid,
    input  logic     [ 3:0] task_sqe_dword,
    input  cmd_tag_t        task_sqe_tag_next,
    output logic            sqe_port_free,
    output logic            mbx_parse_win_valid,
    output cmd_tag_t        mbx_parse_win_tag,
    output logic     [ 3:0] mbx_parse_win_dword,
    input  logic            parse_mbx_win_valid,
    input  logic     [31:0] parse_mbx_win_data
);

  typedef enum logic [2:0] {
    RD_IDLE      = 3'd0,
    RD_STAT      = 3'd1,
    RD_WIN_WAIT  = 3'd2,
    RD_RESP      = 3'd3,
    RD_ALLOC     = 3'd4,
    RD_SLOT_REQ  = 3'd5,
    RD_SLOT_DATA = 3'd6,
    RD_DECODE    = 3'd7
  } rd_state_e;

  logic unused_axil_bits;

  assign unused_axil_bits = ^{fw_mbx_ar.prot, fw_mbx_ar.addr[1:0]};

  // READ STATE
  // The address is registered and decoded in the next cycle, which keeps the register read
  // off the AR input.
  rd_state_e                   rd_state_q;
  logic      [AXIL_ADDR_W-1:2] ar_addr_q;
  logic                        ar_fire;
  logic                        rd_win;
  logic                        rd_slot_data;
  logic      [            3:0] rd_dword_q;
  logic      [            1:0] rresp_q;
  logic                        rd_owner_s1_q;
  logic                        rd_owner_s2_q;
  logic      [           31:0] rd_data_q;
  logic                        win_valid_q;
  logic      [            3:0] win_dword_q;

  assign ar_fire = fw_mbx_arvalid && mbx_fw_arready;
  assign mbx_fw_arready = (rd_state_q == RD_IDLE);
  assign rd_accept = (rd_state_q == RD_DECODE);
  assign rd_reg = mbx_reg_index(ar_addr_q);
  assign rd_win = rd_reg[REG_W:4] == WIN_DATA[REG_W:4];
  assign rd_slot_data = rd_reg[REG_W:4] == SLOT_DATA[REG_W:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_fire) rd_state_q <= RD_DECODE;
        end
        RD_DECODE: begin
          if (rd_win) begin
            rd_state_q <= RD_WIN_WAIT;
          end else if (rd_reg == Q_INFLIGHT) begin
            rd_state_q <= RD_STAT;
          end else if (rd_reg == SLOT_ALLOC) begin
            rd_state_q <= RD_ALLOC;
          end else if (rd_slot_data && slot_window_ok) begin
            rd_state_q <= RD_SLOT_REQ;
          end else begin
            rd_state_q <= RD_RESP;
          end
        end
        RD_STAT:  rd_state_q <= RD_RESP;
        RD_ALLOC: rd_state_q <= RD_RESP;
        RD_WIN_WAIT: begin
          if (parse_mbx_win_valid && rd_owner_s2_q) rd_state_q <= RD_RESP;
        end
        RD_SLOT_REQ: begin
          if (win_rd_fire) begin
            rd_state_q <= RD_SLOT_DATA;
          end else if (ctrl_all_clear) begin
            rd_state_q <= RD_RESP;
          end
        end
        RD_SLOT_DATA: begin
          if (buf_mbx_win_rdata_valid) rd_state_q <= RD_RESP;
        end
        default: begin
          if (fw_mbx_rready) rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
    end else if (ar_fire) begin
      ar_addr_q <= fw_mbx_ar.addr[AXIL_ADDR_W-1:2];
    end
  end

  // READ DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
    end else begin
      if (rd_accept) begin
        rd_data_q <= reg_read_data;
      end else if (rd_state_q == RD_STAT) begin
        rd_data_q <= 32'(arb_mbx_stat_inflight);
      end else if (rd_state_q == RD_ALLOC) begin
        // The clear returns a slot taken in its own cycle, so the read answers none.
        rd_data_q <= (buf_mbx_fw_alloc_ready && !ctrl_all_clear) ?
            {1'b1, 26'd0, buf_mbx_fw_alloc_slot} : '0;
      end else if ((rd_state_q == RD_SLOT_REQ) && !win_rd_fire && ctrl_all_clear) begin
        rd_data_q <= '0;
      end else if ((rd_state_q == RD_WIN_WAIT) && parse_mbx_win_valid && rd_owner_s2_q) begin
        rd_data_q <= parse_mbx_win_data;
      end else if ((rd_state_q == RD_SLOT_DATA) && buf_mbx_win_rdata_valid) begin
        rd_data_q <= buf_mbx_win_rdata[32*rd_dword_q+:32];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rresp_q    <= AXI_RESP_OKAY;
      rd_dword_q <= '0;
    end else if (rd_accept) begin
      rresp_q    <= (rd_slot_data && !slot_window_ok) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rd_dword_q <= rd_reg[3:0];
    end else if ((rd_state_q == RD_SLOT_REQ) && !win_rd_fire && ctrl_all_clear) begin
      rresp_q <= AXI_RESP_SLVERR;
    end
  end

  assign rd_alloc = (rd_state_q == RD_ALLOC);
  assign rd_slot_wait = (rd_state_q == RD_SLOT_REQ);
  assign mbx_fw_rvalid = (rd_state_q == RD_RESP);
  assign mbx_fw_r.data = rd_data_q;
  assign mbx_fw_r.resp = rresp_q;

  // SQE WINDOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= rd_accept && rd_win;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_dword_q <= '0;
    end else begin
      if (rd_accept && rd_win) win_dword_q <= rd_reg[3:0];
    end
  end

  // The task engine uses the port in cycles a WIN_DATA read leaves free. Answers come back two
  // cycles after their request and each side follows its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owner_s1_q <= 1'b0;
      rd_owner_s2_q <= 1'b0;
    end else begin
      rd_owner_s1_q <= win_valid_q;
      rd_owner_s2_q <= rd_owner_s1_q;
    end
  end

  // COMMAND TABLE ADDRESS
  // The tag leaves from a flop of its own, loaded with next cycle's choice, because it drives the
  // read address of every command-table macro and a mux or hold loop ahead of that load misses
  // timing. It is never equal to WIN_TAG's own flop, so synthesis cannot merge the two.
  cmd_tag_t table_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_tag_q <= '0;
    end else begin
      table_tag_q <= (rd_accept && rd_win) ? win_tag_next : task_sqe_tag_next;
    end
  end

  assign sqe_port_free = !win_valid_q;
  assign mbx_parse_win_valid = win_valid_q || task_sqe_valid;
  assign mbx_parse_win_tag = table_tag_q;
  assign mbx_parse_win_dword = win_valid_q ? win_dword_q : task_sqe_dword;

endmodule
