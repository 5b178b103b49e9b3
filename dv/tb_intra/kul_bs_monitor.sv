// Bitstream output rules and capture of the intra build
module kul_bs_monitor #(
    parameter type req_t = kul_pkg::axis_bs_req_t,
    parameter type rsp_t = kul_pkg::axis_bs_rsp_t,
    // Beats that may still pass after an abort before the open packet is cut
    parameter int unsigned CutBeats = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input req_t req_i,
    input rsp_t rsp_i
);

  localparam int unsigned NalSps = 7;

  int unsigned errors = 0;

  // Bytes received and not yet taken, each with a flag for the first byte of an access unit
  byte unsigned byte_q[$];
  bit access_unit_first_q[$];
  longint unsigned received = 0;
  longint unsigned taken = 0;

  // Every slice NAL unit end as its offset since reset and the time of its TLAST beat
  longint unsigned slice_end_q[$];
  longint unsigned slice_time_q[$];

  int unsigned nal_units = 0;
  int unsigned access_units = 0;
  int unsigned cut_units = 0;

  // Open packet
  bit open_q = 1'b0;
  bit packet_tuser;
  int nal_type;
  longint unsigned payload;
  byte unsigned prev1;
  byte unsigned prev2;
  bit abort_armed = 1'b0;
  int unsigned beats_since_abort = 0;

  function automatic void fail(string message);
    errors++;
    $display("kul_bs_monitor: ERROR %s (byte %0d)", message, received);
  endfunction

  // The testbench calls this when it writes CTRL.ABORT
  function automatic void note_abort();
    abort_armed = 1'b1;
    beats_since_abort = 0;
  endfunction

  function automatic bit packet_open();
    return open_q;
  endfunction

  function automatic longint unsigned pending();
    return longint'(byte_q.size());
  endfunction

  function automatic byte unsigned pop_byte(output bit access_unit_first);
    access_unit_first = access_unit_first_q.pop_front();
    taken++;
    return byte_q.pop_front();
  endfunction

  // Slice end at or before the given offset, oldest first
  function automatic bit pop_slice_end(input longint unsigned limit, output longint unsigned when);
    when = 0;
    if (slice_end_q.size() == 0 || slice_end_q[0] > limit) return 1'b0;
    void'(slice_end_q.pop_front());
    when = slice_time_q.pop_front();
    return 1'b1;
  endfunction

  function automatic void store(byte unsigned value, bit access_unit_first);
    byte_q.push_back(value);
    access_unit_first_q.push_back(access_unit_first);
    received++;
  endfunction

  // Packet start: a whole beat of start code
  function automatic void first_beat(req_t beat);
    if (beat.tdata != 32'h0100_0000 || beat.tkeep != 4'hF || beat.tlast) begin
      fail($sformatf(
           "packet starts with data %h keep %h last %0d, not a start code beat",
           beat.tdata,
           beat.tkeep,
           beat.tlast
           ));
    end
    if (received == 0 && !beat.tuser) fail("first packet after reset without TUSER");
    if (beat.tuser) begin
      access_units++;
      abort_armed = 1'b0;
    end
    open_q = 1'b1;
    packet_tuser = beat.tuser;
    nal_type = -1;
    payload = 0;
    prev1 = 8'hFF;
    prev2 = 8'hFF;
    for (int i = 0; i < 4; i++) store(beat.tdata[8*i+:8], beat.tuser && i == 0);
  endfunction

  // Payload bytes, the cut of an abort and the packet end
  function automatic void later_beat(req_t beat);
    if (beat.tuser) fail("TUSER after the first beat of a NAL unit");
    if (abort_armed && ++beats_since_abort > CutBeats) begin
      fail($sformatf("packet still open %0d beats after the abort", beats_since_abort));
      abort_armed = 1'b0;
    end
    if (!beat.tlast && beat.tkeep != 4'hF)
      fail($sformatf("TKEEP %h before the final beat", beat.tkeep));
    if (beat.tlast && beat.tkeep == 4'h0) begin
      if (!abort_armed) fail("empty final beat without an abort");
      abort_armed = 1'b0;
      cut_units++;
      open_q = 1'b0;
      return;
    end
    if (beat.tlast && !(beat.tkeep inside {4'h1, 4'h3, 4'h7, 4'hF})) begin
      fail($sformatf("final TKEEP %h is not a run from byte 0", beat.tkeep));
    end

    for (int i = 0; i < 4; i++) begin
      byte unsigned value;
      if (!beat.tkeep[i]) continue;
      value = beat.tdata[8*i+:8];
      if (payload == 0) begin
        nal_type = int'(value & 8'h1F);
        if (packet_tuser != (nal_type == NalSps)) begin
          fail($sformatf("TUSER %0d on a NAL unit of type %0d", packet_tuser, nal_type));
        end
      end else if (payload >= 2 && prev2 == 0 && prev1 == 0 && value <= 8'h02) begin
        fail($sformatf("00 00 %02h inside a NAL unit, a NAL end without TLAST", value));
      end
      store(value, 1'b0);
      payload++;
      prev2 = prev1;
      prev1 = value;
    end

    if (beat.tlast) begin
      open_q = 1'b0;
      nal_units++;
      if (payload < 2) fail($sformatf("NAL unit of %0d bytes", payload));
      if (prev1 == 0) fail("NAL unit ends in a zero byte");
      if (nal_type == 1 || nal_type == 5) begin
        slice_end_q.push_back(received);
        slice_time_q.push_back($time);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_q.delete();
      access_unit_first_q.delete();
      slice_end_q.delete();
      slice_time_q.delete();
      received = 0;
      taken = 0;
      open_q = 1'b0;
      abort_armed = 1'b0;
    end else if (req_i.tvalid && rsp_i.tready) begin
      if (!open_q) first_beat(req_i);
      else later_beat(req_i);
    end
  end

endmodule
