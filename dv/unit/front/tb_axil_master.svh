// AXI4-Lite master tasks on the m_* signals, included by the front-end testbenches.

logic              m_awvalid;
logic              m_awready;
axil_ax_t          m_aw;
logic              m_wvalid;
logic              m_wready;
axil_w_t           m_w;
logic              m_bvalid;
logic              m_bready;
logic        [1:0] m_bresp;
logic              m_arvalid;
logic              m_arready;
axil_ax_t          m_ar;
logic              m_rvalid;
logic              m_rready;
axil_r_t           m_r;

int unsigned       m_writes_sent;
int unsigned       m_b_seen;
logic        [1:0] m_b_resp_log     [int unsigned];
int unsigned       m_bready_percent;
int unsigned       m_rready_percent;
int unsigned       m_max_delay;
longint            m_last_w_cycle;

task automatic m_init();
  m_awvalid        = 1'b0;
  m_aw             = '0;
  m_wvalid         = 1'b0;
  m_w              = '0;
  m_arvalid        = 1'b0;
  m_ar             = '0;
  m_rready         = 1'b0;
  m_bready         = 1'b0;
  m_writes_sent    = 0;
  m_b_seen         = 0;
  m_bready_percent = 75;
  m_rready_percent = 75;
  m_max_delay      = 2;
  m_last_w_cycle   = -1;
endtask

// B responses are taken with random BREADY and logged in arrival order
always @(negedge clk) begin
  m_bready = ($urandom_range(0, 99) < m_bready_percent);
  #1;
  if (m_bvalid && m_bready) begin
    m_b_resp_log[m_b_seen] = m_bresp;
    m_b_seen++;
  end
end

task automatic m_send_aw(input logic [15:0] addr, input int unsigned delay);
  @(negedge clk);
  repeat (delay) @(negedge clk);
  m_awvalid = 1'b1;
  m_aw.addr = addr;
  m_aw.prot = 3'b000;
  #1;
  while (!m_awready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  m_awvalid = 1'b0;
  m_aw.addr = 16'($urandom);
endtask

task automatic m_send_w(input logic [31:0] data, input logic [3:0] strb, input int unsigned delay,
                        output int unsigned index);
  @(negedge clk);
  repeat (delay) @(negedge clk);
  m_wvalid = 1'b1;
  m_w.data = data;
  m_w.strb = strb;
  #1;
  while (!m_wready) begin
    @(negedge clk);
    #1;
  end
  index = m_writes_sent;
  m_writes_sent++;
  m_last_w_cycle = cycle;
  @(negedge clk);
  m_wvalid = 1'b0;
  m_w.data = $urandom;
endtask

task automatic m_wait_b(input int unsigned index, output logic [1:0] resp);
  while (m_b_seen <= index) @(negedge clk);
  resp = m_b_resp_log[index];
endtask

// AW and W in random order with random gaps, then wait for this write's B
task automatic m_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
  int unsigned index;
  int unsigned aw_delay;
  int unsigned w_delay;
  aw_delay = $urandom_range(0, m_max_delay);
  w_delay  = $urandom_range(0, m_max_delay);
  fork
    m_send_aw(addr, aw_delay);
    m_send_w(data, strb, w_delay, index);
  join
  m_wait_b(index, resp);
endtask

task automatic m_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
  @(negedge clk);
  repeat ($urandom_range(0, m_max_delay)) @(negedge clk);
  m_arvalid = 1'b1;
  m_ar.addr = addr;
  m_ar.prot = 3'b000;
  #1;
  while (!m_arready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  m_arvalid = 1'b0;
  m_ar.addr = 16'($urandom);
  forever begin
    m_rready = ($urandom_range(0, 99) < m_rready_percent);
    #1;
    if (m_rvalid && m_rready) begin
      data = m_r.data;
      resp = m_r.resp;
      break;
    end
    @(negedge clk);
  end
  @(negedge clk);
  m_rready = 1'b0;
endtask
