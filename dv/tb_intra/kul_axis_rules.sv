// AXI4-Stream handshake and reset rules on one link
module kul_axis_rules #(
    parameter type req_t = kul_pkg::axis_pix_req_t,
    parameter type rsp_t = kul_pkg::axis_pix_rsp_t,
    parameter string Name = "stream",
    // The device drives TVALID (an output stream) rather than TREADY (an input stream)
    parameter bit DeviceSends = 1'b0,
    // Rising edges after rst_ni rises for which the device is still in reset
    parameter int unsigned ReleaseEdges = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input req_t req_i,
    input rsp_t rsp_i
);

  int unsigned errors = 0;
  longint unsigned transfers = 0;

  function automatic void fail(string message);
    errors++;
    $display("kul_axis_rules %s: ERROR %s at %0t", Name, message, $time);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && req_i.tvalid && rsp_i.tready) transfers++;
  end

  // Handshake
  valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.tvalid && !rsp_i.tready |=> req_i.tvalid)
  else fail("TVALID dropped before TREADY");

  beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.tvalid && !rsp_i.tready |=> $stable(
      req_i
  ))
  else fail("beat changed before TREADY");

  // The device side stays quiet while rst_ni is low, from the first rising edge after it falls
  logic reset_edge_q = 1'b0;
  always @(posedge clk_i or posedge rst_ni) reset_edge_q <= !rst_ni;

  // and while the release of the reset is synchronized
  int unsigned release_count = ReleaseEdges;
  always @(posedge clk_i) begin
    if (!rst_ni) release_count <= 0;
    else if (release_count < ReleaseEdges) release_count <= release_count + 1;
  end
  wire in_release = rst_ni && release_count < ReleaseEdges;

  if (DeviceSends) begin : gen_out
    quiet_in_reset :
    assert property (@(negedge clk_i) (!rst_ni && reset_edge_q) || in_release |-> !req_i.tvalid)
    else fail("TVALID during reset");
  end else begin : gen_in
    quiet_in_reset :
    assert property (@(negedge clk_i) (!rst_ni && reset_edge_q) || in_release |-> !rsp_i.tready)
    else fail("TREADY during reset");
  end

endmodule
