// Firmware mailbox register map, shared by the mailbox modules.
package okn_mbx_pkg;
  import okn_pkg::*;

  // REGISTER MAP (dword index)
  // The index has one bit more than the map, so an offset outside the map never aliases a register.
  localparam int unsigned REG_W = 7;

  typedef logic [REG_W:0] mbx_reg_t;

  localparam mbx_reg_t MBX_VERSION = 8'h00;
  localparam mbx_reg_t IRQ_STATUS = 8'h01;
  localparam mbx_reg_t IRQ_ENABLE = 8'h02;
  localparam mbx_reg_t FWD_POP = 8'h04;
  localparam mbx_reg_t FWD_COUNT = 8'h05;
  localparam mbx_reg_t FW_HELD = 8'h06;
  localparam mbx_reg_t EVT_POP = 8'h08;
  localparam mbx_reg_t EVT_COUNT = 8'h09;
  localparam mbx_reg_t CPL_DW0 = 8'h0C;
  localparam mbx_reg_t CPL_POST = 8'h0D;
  localparam mbx_reg_t CTRL_ACK = 8'h10;
  localparam mbx_reg_t Q_QID = 8'h14;
  localparam mbx_reg_t Q_BASE_LO = 8'h15;
  localparam mbx_reg_t Q_BASE_HI = 8'h16;
  localparam mbx_reg_t Q_SIZE = 8'h17;
  localparam mbx_reg_t Q_ATTR = 8'h18;
  localparam mbx_reg_t Q_CMD = 8'h19;
  localparam mbx_reg_t Q_INFLIGHT = 8'h1A;
  localparam mbx_reg_t ARB_CFG = 8'h1C;
  localparam mbx_reg_t GRP_SEL = 8'h20;
  localparam mbx_reg_t GRP_T_PEAK = 8'h21;
  localparam mbx_reg_t GRP_TAU_BYTE = 8'h26;
  localparam mbx_reg_t NS_SEL = 8'h28;
  localparam mbx_reg_t NS_SIZE_LO = 8'h29;
  localparam mbx_reg_t NS_SIZE_HI = 8'h2A;
  localparam mbx_reg_t NS_ATTR = 8'h2B;
  localparam mbx_reg_t VEC_SEL = 8'h2C;
  localparam mbx_reg_t VEC_COAL = 8'h2D;
  localparam mbx_reg_t INTR_TICK = 8'h2E;
  localparam mbx_reg_t SLOT_LIMITS = 8'h30;
  localparam mbx_reg_t FW_SLOT_LIMIT = 8'h31;
  localparam mbx_reg_t WIN_TAG = 8'h40;
  localparam mbx_reg_t WIN_DATA = 8'h50;
  localparam mbx_reg_t SLOT_ALLOC = 8'h60;
  localparam mbx_reg_t SLOT_FREE = 8'h61;
  localparam mbx_reg_t SLOT_HELD = 8'h62;
  localparam mbx_reg_t SLOT_ROW = 8'h63;
  localparam mbx_reg_t TASK_XFER = 8'h64;
  localparam mbx_reg_t TASK_OFFSET = 8'h65;
  localparam mbx_reg_t TASK_LEN = 8'h66;
  localparam mbx_reg_t TASK_POST = 8'h67;
  localparam mbx_reg_t TASK_BUSY = 8'h68;
  localparam mbx_reg_t SLOT_DATA = 8'h70;
  localparam mbx_reg_t REG_NONE = 8'h80;

  // Offsets past 0x1FF are undefined, which leaves the low seven dword bits as the index.
  function automatic mbx_reg_t mbx_reg_index(logic [AXIL_ADDR_W-1:2] dword_addr);
    return (dword_addr[AXIL_ADDR_W-1:REG_W+2] == '0) ? {1'b0, dword_addr[REG_W+1:2]} : REG_NONE;
  endfunction

endpackage
