// ers_cdc_handshake: one W-bit transfer at a time from the src clock domain to the dst domain.
// The source data register is held stable while its request toggle crosses through a two-flop
// synchronizer; the destination captures it and pulses dst_valid, then sends the toggle back.
// src_ready is high when no transfer is in flight. Latency: about 3 dst cycles forward and 3
// src cycles back before the next transfer may start.
// Reset: a half reset alone clears its toggle, which the other half takes for a transfer. Each
// half must be in reset before the other's toggle changes and until it has been cleared: reset
// each half with its own domain's reset OR the other's, taken in through ers_rst_sync.
module ers_cdc_handshake #(
    parameter int W = 32
) (
    // source domain
    input  logic         src_clk,
    input  logic         src_rst,
    input  logic         src_valid,
    output logic         src_ready,
    input  logic [W-1:0] src_data,
    // destination domain
    input  logic         dst_clk,
    input  logic         dst_rst,
    output logic         dst_valid,
    output logic [W-1:0] dst_data
);
  logic         src_toggle;
  logic [W-1:0] src_hold;  // stable while the toggle is in flight
  logic         src_ack_sync;
  logic         dst_toggle_sync;
  logic         dst_toggle_seen;

  assign src_ready = (src_toggle == src_ack_sync);

  always_ff @(posedge src_clk) begin
    if (src_rst) src_toggle <= 1'b0;
    else if (src_valid && src_ready) src_toggle <= !src_toggle;
  end

  always_ff @(posedge src_clk) begin
    if (src_valid && src_ready) src_hold <= src_data;
  end

  ers_sync2 #(
      .W(1)
  ) u_sync_req (
      .clk(dst_clk),
      .rst(dst_rst),
      .d  (src_toggle),
      .q  (dst_toggle_sync)
  );

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_toggle_seen <= 1'b0;
      dst_valid <= 1'b0;
    end else begin
      dst_valid <= (dst_toggle_sync != dst_toggle_seen);
      dst_toggle_seen <= dst_toggle_sync;
    end
  end

  // src_hold is stable for at least two dst cycles before the synchronized toggle changes.
  always_ff @(posedge dst_clk) begin
    if (dst_toggle_sync != dst_toggle_seen) dst_data <= src_hold;
  end

  ers_sync2 #(
      .W(1)
  ) u_sync_ack (
      .clk(src_clk),
      .rst(src_rst),
      .d  (dst_toggle_seen),
      .q  (src_ack_sync)
  );
endmodule
