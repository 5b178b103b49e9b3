// APB protocol checker
module kul_apb_checker #(
    parameter type apb_req_t = kul_pkg::apb_req_t,
    parameter type apb_rsp_t = kul_pkg::apb_rsp_t,
    // Rising edges after rst_ni rises for which the completer is still in reset
    parameter int unsigned ReleaseEdges = 0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i
);

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("kul_apb_checker: ERROR %s at %0t", message, $time);
  endfunction

  // Phases
  setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else fail("setup phase not followed by access phase");

  enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else fail("PENABLE without PSEL");

  access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_i.pready |=>
      apb_req_i.psel && apb_req_i.penable)
  else fail("access phase ended before PREADY");

  access_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready |=> !apb_req_i.penable)
  else fail("PENABLE held after the transfer completed");

  // Stable request through the transfer
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !(apb_req_i.penable && apb_rsp_i.pready) |=>
      $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ) && $stable(
      apb_req_i.pprot
  ))
  else fail("request changed inside a transfer");

  // Completer idle during reset, from the first rising edge after rst_ni falls
  logic reset_edge_q = 1'b0;
  always @(posedge clk_i or posedge rst_ni) reset_edge_q <= !rst_ni;

  reset_quiet :
  assert property (@(negedge clk_i) !rst_ni && reset_edge_q |-> !apb_rsp_i.pready)
  else fail("PREADY during reset");

  // Still quiet while the release of the reset is synchronized
  int unsigned release_count = ReleaseEdges;
  always @(posedge clk_i) begin
    if (!rst_ni) release_count <= 0;
    else if (release_count < ReleaseEdges) release_count <= release_count + 1;
  end

  release_quiet :
  assert property (@(negedge clk_i) rst_ni && release_count < ReleaseEdges |-> !apb_rsp_i.pready)
  else fail("PREADY before the completer left reset");

endmodule
