// ers_regbus_err: register-bus responder for an address range whose unit is not built into this
// configuration: every access is answered one cycle after its request with err = 1 (SLVERR)
// and read data zero.
module ers_regbus_err (
    input logic              clk,
    input logic              rst,
          ers_regbus_if.unit bus
);
  logic acked;

  always_ff @(posedge clk) begin
    if (rst) acked <= 1'b0;
    else acked <= bus.req && !acked;
  end

  assign bus.ack   = acked;
  assign bus.rdata = '0;
  assign bus.err   = 1'b1;
endmodule
