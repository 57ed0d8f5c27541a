// BAR0 slave with the NVMe controller registers, doorbell decode and MSI-X access.
module okn_bar_regs
  import okn_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 129
) (
    input logic clk,
    input logic rst_n,

    // BAR0 SLAVE
    input  logic           host_bar_awvalid,
    output logic           bar_host_awready,
    input  axil_ax_t       host_bar_aw,
    input  logic           host_bar_wvalid,
    output logic           bar_host_wready,
    input  axil_w_t        host_bar_w,
    output logic           bar_host_bvalid,
    input  logic           host_bar_bready,
    output logic     [1:0] bar_host_bresp,
    input  logic           host_bar_arvalid,
    output logic           bar_host_arready,
    input  axil_ax_t       host_bar_ar,
    output logic           bar_host_rvalid,
    input  logic           host_bar_rready,
    output axil_r_t        bar_host_r,

    // CONTROLLER
    output logic [31:0] bar_ctrl_cc,
    output logic        bar_ctrl_cc_write,
    output logic [31:0] bar_ctrl_aqa,
    output logic [63:0] bar_ctrl_asq,
    output logic [63:0] bar_ctrl_acq,
    input  logic [31:0] ctrl_bar_csts,

    // DOORBELLS
    output logic      bar_arb_db_valid,
    input  logic      arb_bar_db_ready,
    output doorbell_t bar_arb_db,

    // MSI-X TABLE AND PBA
    output logic                bar_intr_req_valid,
    input  logic                intr_bar_req_ready,
    output msix_access_t        bar_intr_req,
    input  logic                intr_bar_rdata_valid,
    input  logic         [31:0] intr_bar_rdata
);

  // Doorbells past qid 255 are sent as qid 255, which must never be a real queue.
  if (NUM_QUEUES > 255) begin : g_qid_range
    $error("okn_bar_regs: NUM_QUEUES must leave qid 255 unused");
  end

  // CONSTANTS
  localparam logic [31:0] CAP_LO = 32'h1403_0FFF;
  localparam logic [31:0] CAP_HI = 32'h0000_0020;
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;
  localparam logic [31:0] CC_MASK = 32'h00FF_FFF1;
  localparam logic [31:0] AQA_MASK = 32'h0FFF_0FFF;
  localparam logic [31:0] BASE_LO_MASK = 32'hFFFF_F000;
  localparam logic [15:0] BAR_CAP_HI = BAR_CAP + 16'd4;
  localparam logic [15:0] BAR_ASQ_HI = BAR_ASQ + 16'd4;
  localparam logic [15:0] BAR_ACQ_HI = BAR_ACQ + 16'd4;
  localparam int unsigned REG_SEL_W = 4;  // dword index of the register block
  localparam int unsigned B_COUNT_W = 2;
  localparam logic [B_COUNT_W-1:0] B_COUNT_MAX = '1;

  typedef logic [REG_SEL_W-1:0] reg_index_t;

  localparam reg_index_t REG_CAP = BAR_CAP[REG_SEL_W+1:2];
  localparam reg_index_t REG_CAP_HI = BAR_CAP_HI[REG_SEL_W+1:2];
  localparam reg_index_t REG_VS = BAR_VS[REG_SEL_W+1:2];
  localparam reg_index_t REG_INTMS = BAR_INTMS[REG_SEL_W+1:2];
  localparam reg_index_t REG_INTMC = BAR_INTMC[REG_SEL_W+1:2];
  localparam reg_index_t REG_CC = BAR_CC[REG_SEL_W+1:2];
  localparam reg_index_t REG_CSTS = BAR_CSTS[REG_SEL_W+1:2];
  localparam reg_index_t REG_AQA = BAR_AQA[REG_SEL_W+1:2];
  localparam reg_index_t REG_ASQ = BAR_ASQ[REG_SEL_W+1:2];
  localparam reg_index_t REG_ASQ_HI = BAR_ASQ_HI[REG_SEL_W+1:2];
  localparam reg_index_t REG_ACQ = BAR_ACQ[REG_SEL_W+1:2];
  localparam reg_index_t REG_ACQ_HI = BAR_ACQ_HI[REG_SEL_W+1:2];

  // The register decode looks at the dword index alone and checks the upper bits apart.
  if (BAR_ACQ_HI >= 16'(4 << REG_SEL_W)) begin : g_reg_block
    $error("okn_bar_regs: registers must fit the first %0d bytes", 4 << REG_SEL_W);
  end

  typedef enum logic [1:0] {
    REGION_REGS     = 2'd0,
    REGION_DOORBELL = 2'd1,
    REGION_MSIX     = 2'd2,
    REGION_NONE     = 2'd3
  } region_e;

  typedef enum logic [1:0] {
    RD_IDLE       = 2'd0,
    RD_MSIX_ISSUE = 2'd1,
    RD_MSIX_WAIT  = 2'd2,
    RD_RESP       = 2'd3
  } rd_state_e;

  function automatic region_e region_of(logic [AXIL_ADDR_W-1:12] block);
    case (block)
      4'h0: return REGION_REGS;
      4'h1: return REGION_DOORBELL;
      4'h2, 4'h3: return REGION_MSIX;
      default: return REGION_NONE;
    endcase
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [AXIL_STRB_W-1:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // REGISTERS
  logic [31:0] cc_q;
  logic [31:0] intm_q;
  logic [31:0] aqa_q;
  logic [63:0] asq_q;
  logic [63:0] acq_q;
  logic        cc_write_q;

  logic        unused_prot;

  assign unused_prot = ^{host_bar_aw.prot, host_bar_ar.prot};

  // WRITE CHANNEL
  // One AW and one W are held ahead of their write, so both readies come from the hold flops
  // alone. A write takes effect in the cycle both halves are present, which keeps the doorbell
  // and CC pulse one cycle after an AW and W that arrive together.
  logic                           aw_held_q;
  logic         [AXIL_ADDR_W-1:2] aw_addr_q;  // dword address
  logic                           w_held_q;
  axil_w_t                        w_held_data_q;
  logic                           write_aw_valid;
  logic                           write_w_valid;
  logic         [AXIL_ADDR_W-1:2] write_addr;
  region_e                        write_region;
  logic                           write_in_regs;
  logic         [  REG_SEL_W-1:0] write_reg_index;
  logic                           write_b_room;
  logic                           write_allowed;
  logic                           write_fire;
  logic                           write_reg_fire;
  logic                           write_msix_fire;
  logic         [           31:0] write_data;
  logic         [AXIL_STRB_W-1:0] write_strb;
  logic         [  B_COUNT_W-1:0] b_count_q;
  logic                           b_fire;
  logic                           msix_valid_q;
  msix_access_t                   msix_req_q;
  logic                           msix_fire;

  assign write_aw_valid = aw_held_q || host_bar_awvalid;
  assign write_w_valid = w_held_q || host_bar_wvalid;
  assign write_addr = aw_held_q ? aw_addr_q : host_bar_aw.addr[AXIL_ADDR_W-1:2];
  assign write_data = w_held_q ? w_held_data_q.data : host_bar_w.data;
  assign write_strb = w_held_q ? w_held_data_q.strb : host_bar_w.strb;
  assign write_region = region_of(write_addr[AXIL_ADDR_W-1:12]);
  assign write_in_regs = (write_addr[AXIL_ADDR_W-1:REG_SEL_W+2] == '0);
  assign write_reg_index = write_addr[REG_SEL_W+1:2];
  assign write_b_room = (b_count_q != B_COUNT_MAX);
  assign write_allowed = write_b_room &&
      !((write_region == REGION_MSIX) && msix_valid_q) &&
      !((write_region == REGION_DOORBELL) && !arb_bar_db_ready);
  assign write_fire = write_aw_valid && write_w_valid && write_allowed;
  assign write_reg_fire = write_aw_valid && write_w_valid && write_b_room && write_in_regs;
  assign write_msix_fire = write_fire && (write_region == REGION_MSIX);

  assign bar_host_awready = !aw_held_q;
  assign bar_host_wready = !w_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      aw_held_q <= write_aw_valid && !write_fire;
      w_held_q  <= write_w_valid && !write_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
    end else begin
      if (host_bar_awvalid && !aw_held_q) aw_addr_q <= host_bar_aw.addr[AXIL_ADDR_W-1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_data_q <= '0;
    end else begin
      if (host_bar_wvalid && !w_held_q) w_held_data_q <= host_bar_w;
    end
  end

  // WRITE RESPONSES
  // Every write answers OKAY, so only the number owed is kept.
  assign b_fire = bar_host_bvalid && host_bar_bready;
  assign bar_host_bvalid = (b_count_q != '0);
  assign bar_host_bresp = AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q <= '0;
    end else begin
      if (write_fire != b_fire) b_count_q <= write_fire ? b_count_q + 1'b1 : b_count_q - 1'b1;
    end
  end

  // REGISTER WRITES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q   <= '0;
      intm_q <= '0;
      aqa_q  <= '0;
      asq_q  <= '0;
      acq_q  <= '0;
    end else begin
      if (write_reg_fire && (write_reg_index == REG_CC)) begin
        cc_q <= merge_bytes(cc_q, write_data, write_strb) & CC_MASK;
      end
      if (write_reg_fire && (write_reg_index == REG_INTMS)) begin
        intm_q <= intm_q | merge_bytes('0, write_data, write_strb);
      end
      if (write_reg_fire && (write_reg_index == REG_INTMC)) begin
        intm_q <= intm_q & ~merge_bytes('0, write_data, write_strb);
      end
      if (write_reg_fire && (write_reg_index == REG_AQA)) begin
        aqa_q <= merge_bytes(aqa_q, write_data, write_strb) & AQA_MASK;
      end
      if (write_reg_fire && (write_reg_index == REG_ASQ)) begin
        asq_q[31:0] <= merge_bytes(asq_q[31:0], write_data, write_strb) & BASE_LO_MASK;
      end
      if (write_reg_fire && (write_reg_index == REG_ASQ_HI)) begin
        asq_q[63:32] <= merge_bytes(asq_q[63:32], write_data, write_strb);
      end
      if (write_reg_fire && (write_reg_index == REG_ACQ)) begin
        acq_q[31:0] <= merge_bytes(acq_q[31:0], write_data, write_strb) & BASE_LO_MASK;
      end
      if (write_reg_fire && (write_reg_index == REG_ACQ_HI)) begin
        acq_q[63:32] <= merge_bytes(acq_q[63:32], write_data, write_strb);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_write_q <= 1'b0;
    end else begin
      cc_write_q <= write_reg_fire && (write_reg_index == REG_CC);
    end
  end

  assign bar_ctrl_cc = cc_q;
  assign bar_ctrl_cc_write = cc_write_q;
  assign bar_ctrl_aqa = aqa_q;
  assign bar_ctrl_asq = asq_q;
  assign bar_ctrl_acq = acq_q;

  // DOORBELL DECODE
  logic            db_valid_q;
  doorbell_t       db_q;
  logic            write_db_fire;
  logic      [8:0] write_db_index;
  qid_t            write_db_qid;

  assign write_db_fire  = write_fire && (write_region == REGION_DOORBELL);
  assign write_db_index = write_addr[11:3];
  assign write_db_qid   = write_db_index[8] ? '1 : write_db_index[QID_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid_q <= 1'b0;
    end else begin
      db_valid_q <= write_db_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_q <= '0;
    end else begin
      if (write_db_fire) begin
        db_q.is_cq <= write_addr[2];
        db_q.qid   <= write_db_qid;
        db_q.value <= write_data[DB_VALUE_W-1:0];
      end
    end
  end

  assign bar_arb_db_valid = db_valid_q;
  assign bar_arb_db = db_q;

  // READ CHANNEL
  rd_state_e        rd_state_q;
  logic      [12:2] rd_addr_q;  // MSI-X table or PBA dword
  logic      [31:0] rd_data_q;
  logic             rd_blank_q;  // register read outside the register block
  logic             ar_fire;
  logic             read_msix_issue;
  logic      [31:0] reg_read_data;

  assign ar_fire = host_bar_arvalid && bar_host_arready;
  assign bar_host_arready = (rd_state_q == RD_IDLE);
  assign read_msix_issue = (rd_state_q == RD_MSIX_ISSUE) && !msix_valid_q && !write_msix_fire;

  always_comb begin
    case (host_bar_ar.addr[REG_SEL_W+1:2])
      REG_CAP:    reg_read_data = CAP_LO;
      REG_CAP_HI: reg_read_data = CAP_HI;
      REG_VS:     reg_read_data = VS_VALUE;
      REG_INTMS:  reg_read_data = intm_q;
      REG_INTMC:  reg_read_data = intm_q;
      REG_CC:     reg_read_data = cc_q;
      REG_CSTS:   reg_read_data = ctrl_bar_csts;
      REG_AQA:    reg_read_data = aqa_q;
      REG_ASQ:    reg_read_data = asq_q[31:0];
      REG_ASQ_HI: reg_read_data = asq_q[63:32];
      REG_ACQ:    reg_read_data = acq_q[31:0];
      REG_ACQ_HI: reg_read_data = acq_q[63:32];
      default:    reg_read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_fire) begin
            rd_state_q <= (region_of(host_bar_ar.addr[AXIL_ADDR_W-1:12]) == REGION_MSIX) ?
                RD_MSIX_ISSUE : RD_RESP;
          end
        end
        RD_MSIX_ISSUE: begin
          if (read_msix_issue) rd_state_q <= RD_MSIX_WAIT;
        end
        RD_MSIX_WAIT: begin
          if (intr_bar_rdata_valid) rd_state_q <= RD_RESP;
        end
        default: begin
          if (host_bar_rready) rd_state_q <= RD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q <= '0;
    end else begin
      if (ar_fire) rd_addr_q <= host_bar_ar.addr[12:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= '0;
    end else begin
      if (ar_fire) begin
        rd_data_q <= reg_read_data;
      end else if ((rd_state_q == RD_MSIX_WAIT) && intr_bar_rdata_valid) begin
        rd_data_q <= intr_bar_rdata;
      end
    end
  end

  // The register select uses the dword index alone, and an access above the block is blanked
  // at the output to keep the upper address bits off the read data path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_blank_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        rd_blank_q <= (host_bar_ar.addr[AXIL_ADDR_W-1:REG_SEL_W+2] != '0);
      end else if ((rd_state_q == RD_MSIX_WAIT) && intr_bar_rdata_valid) begin
        rd_blank_q <= 1'b0;
      end
    end
  end

  assign bar_host_rvalid = (rd_state_q == RD_RESP);
  assign bar_host_r.data = rd_blank_q ? '0 : rd_data_q;
  assign bar_host_r.resp = AXI_RESP_OKAY;

  // MSI-X REQUESTS
  // Writes win the shared request register over a waiting read.
  assign msix_fire = msix_valid_q && intr_bar_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_valid_q <= 1'b0;
    end else begin
      if (write_msix_fire || read_msix_issue) begin
        msix_valid_q <= 1'b1;
      end else if (msix_fire) begin
        msix_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_req_q <= '0;
    end else begin
      if (write_msix_fire) begin
        msix_req_q.write  <= 1'b1;
        msix_req_q.pba    <= write_addr[12];
        msix_req_q.offset <= {write_addr[11:2], 2'b00};
        msix_req_q.wdata  <= write_data;
        msix_req_q.strb   <= write_strb;
      end else if (read_msix_issue) begin
        msix_req_q.write  <= 1'b0;
        msix_req_q.pba    <= rd_addr_q[12];
        msix_req_q.offset <= {rd_addr_q[11:2], 2'b00};
        msix_req_q.wdata  <= '0;
        msix_req_q.strb   <= '0;
      end
    end
  end

  assign bar_intr_req_valid = msix_valid_q;

  assign bar_intr_req = msix_req_q;

endmodule
