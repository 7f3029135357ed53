// ers_regbus_if: core-domain register bus, register block to the units that own registers.
// A request (req high, addr, we, wdata, wstrb stable) is held until the unit answers with a
// one-cycle ack carrying rdata and err (err: the access is refused, the AXI4-Lite response is
// SLVERR). ack comes at least one cycle after req rises; req falls in the cycle after ack.
// addr is a byte address inside the unit's range; accesses are 32-bit aligned.
interface ers_regbus_if (
    input logic clk,
    input logic rst
);
  logic req;
  logic we;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic ack;
  logic [31:0] rdata;
  logic err;

  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      output wstrb,
      input ack,
      input rdata,
      input err
  );
  modport unit(
      input req,
      input we,
      input addr,
      input wdata,
      input wstrb,
      output ack,
      output rdata,
      output err
  );
  modport mon(
      input req,
      input we,
      input addr,
      input wdata,
      input wstrb,
      input ack,
      input rdata,
      input err
  );
endinterface
