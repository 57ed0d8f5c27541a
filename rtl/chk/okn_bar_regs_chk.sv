// Assertions bound into okn_bar_regs.
module okn_bar_regs_chk
  import okn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           host_bar_awvalid,
    input logic                           bar_host_awready,
    input axil_ax_t                       host_bar_aw,
    input logic                           host_bar_wvalid,
    input logic                           bar_host_wready,
    input axil_w_t                        host_bar_w,
    input logic                           bar_host_bvalid,
    input logic                           host_bar_bready,
    input logic         [            1:0] bar_host_bresp,
    input logic                           host_bar_arvalid,
    input logic                           bar_host_arready,
    input axil_ax_t                       host_bar_ar,
    input logic                           bar_host_rvalid,
    input logic                           host_bar_rready,
    input axil_r_t                        bar_host_r,
    input logic                           bar_ctrl_cc_write,
    input logic                           bar_arb_db_valid,
    input logic                           bar_intr_req_valid,
    input logic                           intr_bar_req_ready,
    input msix_access_t                   bar_intr_req,
    input logic                           intr_bar_rdata_valid,
    input logic                           arb_bar_db_ready,
    input logic                           aw_held_q,
    input logic                           w_held_q,
    input logic                           write_fire,
    input logic                           write_aw_valid,
    input logic                           write_w_valid,
    input logic         [AXIL_ADDR_W-1:2] write_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions are disabled through a flop so that rst_n keeps only its asynchronous use.
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  logic unused_offset;

  assign unused_offset = ^write_addr[11:2];

  // MASTER SIDE HOLDS ITS REQUESTS
  a_aw_held :
  assert property (disable iff (!checks_on_q)
    host_bar_awvalid && !bar_host_awready |=> host_bar_awvalid && $stable(
      host_bar_aw
  ));

  a_w_held :
  assert property (disable iff (!checks_on_q)
    host_bar_wvalid && !bar_host_wready |=> host_bar_wvalid && $stable(
      host_bar_w
  ));

  a_ar_held :
  assert property (disable iff (!checks_on_q)
    host_bar_arvalid && !bar_host_arready |=> host_bar_arvalid && $stable(
      host_bar_ar
  ));

  // RESPONSES AND MSI-X REQUESTS HOLD
  a_b_held :
  assert property (disable iff (!checks_on_q)
    bar_host_bvalid && !host_bar_bready |=> bar_host_bvalid && $stable(
      bar_host_bresp
  ));

  a_r_held :
  assert property (disable iff (!checks_on_q)
    bar_host_rvalid && !host_bar_rready |=> bar_host_rvalid && $stable(
      bar_host_r
  ));

  a_msix_held :
  assert property (disable iff (!checks_on_q)
    bar_intr_req_valid && !intr_bar_req_ready |=> bar_intr_req_valid && $stable(
      bar_intr_req
  ));

  a_bresp_okay :
  assert property (disable iff (!checks_on_q) bar_host_bvalid |-> bar_host_bresp == AXI_RESP_OKAY);

  // WRITE PAIRING AND DOORBELL LATENCY
  a_fire_has_both :
  assert property (disable iff (!checks_on_q) write_fire |-> write_aw_valid && write_w_valid);

  a_held_until_fire :
  assert property (disable iff (!checks_on_q)
    write_aw_valid && write_w_valid && !write_fire |=> aw_held_q && w_held_q);

  a_doorbell_next_cycle :
  assert property (disable iff (!checks_on_q)
    write_fire && (write_addr[AXIL_ADDR_W-1:12] == 4'h1) |=> bar_arb_db_valid);

  a_doorbell_only_from_write :
  assert property (disable iff (!checks_on_q) bar_arb_db_valid |-> $past(
      write_fire && arb_bar_db_ready
  ));

  a_cc_write_only_from_write :
  assert property (disable iff (!checks_on_q) bar_ctrl_cc_write |-> $past(write_fire));

  // MSI-X READ DATA ONLY WHEN OWED
  logic [1:0] msix_reads_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_reads_owed_q <= '0;
    end else begin
      if ((bar_intr_req_valid && intr_bar_req_ready && !bar_intr_req.write) != intr_bar_rdata_valid)
      begin
        msix_reads_owed_q <= intr_bar_rdata_valid ? msix_reads_owed_q - 1'b1 :
            msix_reads_owed_q + 1'b1;
      end
    end
  end

  a_msix_rdata_owed :
  assert property (disable iff (!checks_on_q) intr_bar_rdata_valid |-> msix_reads_owed_q != '0);

  a_one_msix_read :
  assert property (disable iff (!checks_on_q) msix_reads_owed_q <= 2'd1);

  // CONTROL OUTPUTS KNOWN
  a_known :
  assert property (disable iff (!checks_on_q) !$isunknown(
      {
        bar_host_awready,
        bar_host_wready,
        bar_host_bvalid,
        bar_host_arready,
        bar_host_rvalid,
        bar_ctrl_cc_write,
        bar_arb_db_valid,
        bar_intr_req_valid
      }
  ));

endmodule

bind okn_bar_regs okn_bar_regs_chk u_bar_regs_chk (.*);
