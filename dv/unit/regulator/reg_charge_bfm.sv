// Behavioural charge driver: one byte charge per admitted command after a host round trip.
module reg_charge_bfm
  import okn_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 64
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          arb_reg_charge_valid,
    output group_charge_t arb_reg_charge
);

  typedef struct {
    longint      due;
    int unsigned group;
    int unsigned length_units;
  } charge_t;

  charge_t     waiting      [$];
  longint      cycle_count;
  int unsigned charges_sent;

  initial begin
    cycle_count  = 0;
    charges_sent = 0;
  end

  // a command admitted now is charged delay cycles later, in due order
  function automatic void schedule(int unsigned group, int unsigned length_units,
                                   int unsigned delay);
    charge_t c;
    int unsigned pos;
    c.due = cycle_count + longint'(delay);
    c.group = group;
    c.length_units = length_units;
    pos = waiting.size();
    while (pos > 0 && waiting[pos-1].due > c.due) pos--;
    waiting.insert(pos, c);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) waiting.delete();
    cycle_count++;
  end

  always @(negedge clk) begin
    arb_reg_charge_valid <= 1'b0;
    if (rst_n && waiting.size() > 0 && waiting[0].due <= cycle_count) begin
      charge_t c;
      c = waiting.pop_front();
      arb_reg_charge_valid <= 1'b1;
      arb_reg_charge.group <= group_t'(c.group);
      arb_reg_charge.length_units <= units_t'(c.length_units);
      charges_sent++;
    end
  end

endmodule
