// AXI4 protocol checker for one manager port
module kul_axi_checker #(
    parameter type axi_req_t = kul_pkg::axi_req_t,
    parameter type axi_rsp_t = kul_pkg::axi_rsp_t,
    parameter int unsigned IdWidth = kul_pkg::AxiIdWidth,
    parameter int unsigned MaxBeats = 16,
    parameter int unsigned BeatBytes = kul_pkg::AxiStrbWidth,
    // Rising edges after rst_ni rises for which the manager is still in reset
    parameter int unsigned ReleaseEdges = 0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i
);

  localparam int unsigned NumIds = 2 ** IdWidth;
  localparam int unsigned PageBytes = 4096;

  int unsigned errors = 0;

  // Burst bytes and page crossing
  function automatic bit crosses_page(longint unsigned addr, int unsigned len, int unsigned size);
    longint unsigned offset = addr % PageBytes;
    return offset + longint'(len + 1) * (longint'(1) << size) > PageBytes;
  endfunction

  // W beats against AWLEN, R beats against ARLEN
  int unsigned aw_len_q[$];
  int unsigned w_done_q[$];
  int unsigned w_count = 0;
  int unsigned ar_len_q[NumIds][$];
  int unsigned r_count[NumIds];
  int unsigned b_expected[NumIds];
  logic [IdWidth-1:0] aw_id_q[$];

  task automatic fail(string message);
    errors++;
    $display("kul_axi_checker: ERROR %s at %0t", message, $time);
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_len_q.delete();
      w_done_q.delete();
      aw_id_q.delete();
      w_count = 0;
      for (int id = 0; id < NumIds; id++) begin
        ar_len_q[id].delete();
        r_count[id] = 0;
        b_expected[id] = 0;
      end
    end else begin
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        aw_len_q.push_back(int'(axi_req_i.aw.len));
        aw_id_q.push_back(axi_req_i.aw.id);
      end
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
        w_count++;
        if (axi_req_i.w.last) begin
          w_done_q.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_len_q.size() != 0 && w_done_q.size() != 0) begin
        if (w_done_q[0] != aw_len_q[0] + 1) begin
          fail($sformatf("write burst of %0d beats for AWLEN %0d", w_done_q[0], aw_len_q[0]));
        end
        b_expected[aw_id_q[0]]++;
        void'(aw_len_q.pop_front());
        void'(aw_id_q.pop_front());
        void'(w_done_q.pop_front());
      end
      if (aw_len_q.size() != 0 && w_count > aw_len_q[0] + 1) begin
        fail($sformatf("no WLAST after %0d beats for AWLEN %0d", w_count, aw_len_q[0]));
      end

      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        if (b_expected[axi_rsp_i.b.id] == 0) begin
          fail($sformatf("write response for ID %0d with no complete write", axi_rsp_i.b.id));
        end else begin
          b_expected[axi_rsp_i.b.id]--;
        end
      end

      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        ar_len_q[axi_req_i.ar.id].push_back(int'(axi_req_i.ar.len));
      end
      if (axi_rsp_i.r_valid && axi_req_i.r_ready) begin
        automatic int id = int'(axi_rsp_i.r.id);
        if (ar_len_q[id].size() == 0) begin
          fail($sformatf("read data for ID %0d with no read outstanding", id));
        end else begin
          r_count[id]++;
          if (axi_rsp_i.r.last != (r_count[id] == ar_len_q[id][0] + 1)) begin
            fail($sformatf(
                 "RLAST %0d on beat %0d for ARLEN %0d",
                 axi_rsp_i.r.last,
                 r_count[id],
                 ar_len_q[id][0]
                 ));
          end
          if (axi_rsp_i.r.last) begin
            void'(ar_len_q[id].pop_front());
            r_count[id] = 0;
          end
        end
      end
    end
  end

  // Manager side
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else fail("AW dropped or changed before AWREADY");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else fail("W dropped or changed before WREADY");

  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else fail("AR dropped or changed before ARREADY");

  aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.aw_valid |-> !crosses_page(
      longint'(axi_req_i.aw.addr), int'(axi_req_i.aw.len), int'(axi_req_i.aw.size)
  ))
  else
    fail($sformatf("write burst at %h len %0d crosses 4 KB", axi_req_i.aw.addr, axi_req_i.aw.len));

  ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.ar_valid |-> !crosses_page(
      longint'(axi_req_i.ar.addr), int'(axi_req_i.ar.len), int'(axi_req_i.ar.size)
  ))
  else
    fail($sformatf("read burst at %h len %0d crosses 4 KB", axi_req_i.ar.addr, axi_req_i.ar.len));

  // Burst shape and fixed attributes of this design
  aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid |-> axi_req_i.aw.burst == kul_pkg::AxiBurstIncr &&
      (1 << axi_req_i.aw.size) == BeatBytes && int'(axi_req_i.aw.len) < MaxBeats &&
      axi_req_i.aw.addr % BeatBytes == 0 && axi_req_i.aw.lock == 1'b0 &&
      axi_req_i.aw.cache == 4'b0011 && axi_req_i.aw.prot == 3'b000 && axi_req_i.aw.qos == 4'd0)
  else fail($sformatf("unexpected AW attributes %p", axi_req_i.aw));

  ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid |-> axi_req_i.ar.burst == kul_pkg::AxiBurstIncr &&
      (1 << axi_req_i.ar.size) == BeatBytes && int'(axi_req_i.ar.len) < MaxBeats &&
      axi_req_i.ar.addr % BeatBytes == 0 && axi_req_i.ar.lock == 1'b0 &&
      axi_req_i.ar.cache == 4'b0011 && axi_req_i.ar.prot == 3'b000 && axi_req_i.ar.qos == 4'd0)
  else fail($sformatf("unexpected AR attributes %p", axi_req_i.ar));

  // Subordinate side
  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid && !axi_req_i.r_ready |=> axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ))
  else fail("R dropped or changed before RREADY");

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid && !axi_req_i.b_ready |=> axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ))
  else fail("B dropped or changed before BREADY");

  // Quiet during reset, from the first rising edge after rst_ni falls
  logic reset_edge_q = 1'b0;
  always @(posedge clk_i or posedge rst_ni) reset_edge_q <= !rst_ni;

  reset_quiet :
  assert property (@(negedge clk_i)
    !rst_ni && reset_edge_q |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid &&
      !axi_req_i.r_ready && !axi_req_i.b_ready && !axi_rsp_i.r_valid && !axi_rsp_i.b_valid)
  else fail("valid or ready driven during reset");

  // The manager's own signals stay quiet while the release of the reset is synchronized
  int unsigned release_count = ReleaseEdges;
  always @(posedge clk_i) begin
    if (!rst_ni) release_count <= 0;
    else if (release_count < ReleaseEdges) release_count <= release_count + 1;
  end

  release_quiet :
  assert property (@(negedge clk_i)
    rst_ni && release_count < ReleaseEdges |-> !axi_req_i.aw_valid && !axi_req_i.w_valid &&
      !axi_req_i.ar_valid && !axi_req_i.r_ready && !axi_req_i.b_ready)
  else fail("valid or ready driven before the manager left reset");

endmodule
