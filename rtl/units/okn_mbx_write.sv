// Firmware mailbox write channel, with completion posts and queue commands.
module okn_mbx_write
  import okn_pkg::*;
  import okn_mbx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_quiesce,
    input logic ctrl_all_clear,
    input logic admin_sq_load,     // the admin SQ is created at an enable

    // MAILBOX WRITE CHANNEL
    input  logic           fw_mbx_awvalid,
    output logic           mbx_fw_awready,
    input  axil_ax_t       fw_mbx_aw,
    input  logic           fw_mbx_wvalid,
    output logic           mbx_fw_wready,
    input  axil_w_t        fw_mbx_w,
    output logic           mbx_fw_bvalid,
    input  logic           fw_mbx_bready,
    output logic     [1:0] mbx_fw_bresp,

    // DECODED WRITE
    output logic            wr_exec,
    output mbx_reg_t        wr_reg,
    output logic     [31:0] wr_data,
    output logic     [ 3:0] wr_dword,
    output logic            wr_slot_wait,       // SLOT_DATA write waits for the slot window
    input  logic            win_wr_fire,
    input  logic            slot_window_ok,
    input  logic            cpl_tag_in_task,
    input  logic            free_allowed,
    input  logic            post_answer_valid,
    input  logic            post_refused,

    // COMPLETION POSTS AND QUEUE COMMANDS
    output logic mbx_cpl_fw_valid,
    input logic cpl_mbx_fw_ready,
    input logic cpl_mbx_fw_result_valid,
    input logic cpl_mbx_fw_refused,
    output logic cpl_result_ok,
    output logic mbx_ctrl_qcfg_valid,
    input logic ctrl_mbx_qcfg_ready,
    input logic ctrl_mbx_qcfg_refused  // held from the cycle after the handshake
);

  typedef enum logic [2:0] {
    WR_IDLE     = 3'd0,
    WR_CPL_POST = 3'd1,
    WR_CPL_WAIT = 3'd2,
    WR_QCFG     = 3'd3,
    WR_RESP     = 3'd4,
    WR_SETTLE   = 3'd5,
    WR_TASK     = 3'd6,
    WR_WIN      = 3'd7
  } wr_state_e;

  // Queue commands are answered only once the admission pipeline has taken them in.
  localparam int unsigned QCFG_SETTLE_CYCLES = 4;

  logic unused_axil_bits;

  assign unused_axil_bits = ^{fw_mbx_aw.prot, fw_mbx_aw.addr[1:0], fw_mbx_w.strb};

  // ADDRESS AND DATA HOLD
  // One write at a time: AW and W are held until the B handshake.
  wr_state_e                   wr_state_q;
  logic                        aw_held_q;
  logic      [AXIL_ADDR_W-1:2] aw_addr_q;
  logic                        w_held_q;
  logic      [           31:0] w_data_q;
  logic                        b_fire;
  logic      [            1:0] bresp_q;
  logic                        cpl_fire;
  logic                        qcfg_fire;
  logic      [            2:0] settle_q;
  logic                        settle_done;
  logic                        wr_slot_data;
  logic                        wr_refused;

  // COMPLETION POSTS DURING A RESET
  // From the start of a controller reset until the admin SQ is loaded at the next enable, a
  // completion can only belong to a command of the old controller. It is answered at once and
  // never offered, because the new admin CQ may already exist when it would reach okn_cpl.
  logic                        cpl_drop_q;
  logic                        cpl_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_drop_q <= 1'b0;
    end else if (ctrl_all_quiesce || admin_sq_load) begin
      cpl_drop_q <= ctrl_all_quiesce;
    end
  end

  assign cpl_drop = cpl_drop_q || ctrl_all_quiesce || ctrl_all_clear;

  // Writes that are answered SLVERR at once, with no effect
  assign wr_slot_data = wr_reg[REG_W:4] == SLOT_DATA[REG_W:4];
  assign wr_refused = ((wr_reg == CPL_POST) && cpl_tag_in_task) ||
      ((wr_reg == SLOT_FREE) && !free_allowed) || (wr_slot_data && !slot_window_ok);

  assign mbx_fw_awready = !aw_held_q;
  assign mbx_fw_wready = !w_held_q;
  assign wr_exec = (wr_state_q == WR_IDLE) && aw_held_q && w_held_q;
  assign wr_reg = mbx_reg_index(aw_addr_q);
  assign wr_data = w_data_q;
  assign wr_dword = aw_addr_q[5:2];
  assign b_fire = mbx_fw_bvalid && fw_mbx_bready;
  assign cpl_fire = mbx_cpl_fw_valid && cpl_mbx_fw_ready;
  assign qcfg_fire = mbx_ctrl_qcfg_valid && ctrl_mbx_qcfg_ready;
  assign settle_done = (wr_state_q == WR_SETTLE) && (settle_q == 3'(QCFG_SETTLE_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (b_fire) begin
        aw_held_q <= 1'b0;
      end else if (fw_mbx_awvalid && mbx_fw_awready) begin
        aw_held_q <= 1'b1;
      end
      if (b_fire) begin
        w_held_q <= 1'b0;
      end else if (fw_mbx_wvalid && mbx_fw_wready) begin
        w_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
      w_data_q  <= '0;
    end else begin
      if (fw_mbx_awvalid && mbx_fw_awready) aw_addr_q <= fw_mbx_aw.addr[AXIL_ADDR_W-1:2];
      if (fw_mbx_wvalid && mbx_fw_wready) w_data_q <= fw_mbx_w.data;
    end
  end

  // WRITE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
    end else begin
      case (wr_state_q)
        // A queue command taken in the clear cycle is dropped and answered at once.
        WR_IDLE: begin
          if (wr_exec) begin
            if ((cpl_drop && (wr_reg == CPL_POST)) || (ctrl_all_clear && (wr_reg == Q_CMD))) begin
              wr_state_q <= WR_RESP;
            end else if ((wr_reg == CPL_POST) && !cpl_tag_in_task) begin
              wr_state_q <= WR_CPL_POST;
            end else if (wr_reg == Q_CMD) begin
              wr_state_q <= WR_QCFG;
            end else if (wr_reg == TASK_POST) begin
              wr_state_q <= WR_TASK;
            end else if (wr_slot_data && slot_window_ok) begin
              wr_state_q <= WR_WIN;
            end else begin
              wr_state_q <= WR_RESP;
            end
          end
        end
        WR_TASK: begin
          if (post_answer_valid) wr_state_q <= WR_RESP;
        end
        WR_WIN: begin
          if (win_wr_fire || ctrl_all_clear) wr_state_q <= WR_RESP;
        end
        // okn_cpl drops a post it takes in the clear cycle, so the clear ends the post either way.
        WR_CPL_POST: begin
          if (ctrl_all_clear) begin
            wr_state_q <= WR_RESP;
          end else if (cpl_fire) begin
            wr_state_q <= cpl_mbx_fw_result_valid ? WR_RESP : WR_CPL_WAIT;
          end
        end
        // A controller reset drops a completion still owed, so the post is answered OKAY.
        WR_CPL_WAIT: begin
          if (cpl_mbx_fw_result_valid || ctrl_all_clear) wr_state_q <= WR_RESP;
        end
        WR_QCFG: begin
          if (ctrl_all_clear) begin
            wr_state_q <= WR_RESP;
          end else if (qcfg_fire) begin
            wr_state_q <= WR_SETTLE;
          end
        end
        WR_SETTLE: begin
          if (settle_done) wr_state_q <= WR_RESP;
        end
        default: begin
          if (b_fire) wr_state_q <= WR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (wr_state_q == WR_SETTLE) begin
      settle_q <= settle_q + 1'b1;
    end else if (settle_q != '0) begin
      settle_q <= '0;
    end
  end

  // WRITE RESPONSE
  logic cpl_result_taken;

  assign cpl_result_taken = cpl_mbx_fw_result_valid
      && ((wr_state_q == WR_CPL_WAIT) || (cpl_fire && !ctrl_all_clear));
  assign cpl_result_ok = cpl_result_taken && !cpl_mbx_fw_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= AXI_RESP_OKAY;
    end else begin
      if (wr_exec) begin
        bresp_q <= wr_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if ((wr_state_q == WR_WIN) && !win_wr_fire && ctrl_all_clear) begin
        bresp_q <= AXI_RESP_SLVERR;
      end else if (cpl_result_taken) begin
        bresp_q <= cpl_mbx_fw_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if ((wr_state_q == WR_TASK) && post_answer_valid) begin
        bresp_q <= post_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (settle_done) begin
        bresp_q <= ctrl_mbx_qcfg_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign mbx_fw_bvalid = (wr_state_q == WR_RESP);
  assign mbx_fw_bresp = bresp_q;
  assign wr_slot_wait = (wr_state_q == WR_WIN);
  assign mbx_ctrl_qcfg_valid = (wr_state_q == WR_QCFG);
  assign mbx_cpl_fw_valid = (wr_state_q == WR_CPL_POST);

endmodule
