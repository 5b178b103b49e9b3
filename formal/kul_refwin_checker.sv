// Slot ownership of kul_refwin: a completed strip is never replaced or written while a
// client holds a lock over it, or while a granted request waits to be taken. A client
// that asks for a lock behind its held one has finished with the held one.
module kul_refwin_checker #(
    parameter  int unsigned NumSlots   = 12,
    parameter  int unsigned SlotWidth  = $clog2(NumSlots),
    localparam int unsigned NumClients = 2,
    localparam int unsigned StripWidth = 16
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  clear_i,
    input logic [  NumSlots-1:0]                 valid_i,
    input logic [  NumSlots-1:0]                 done_i,
    input logic [StripWidth-1:0]                 strip_i        [NumSlots],
    input logic                                  write_i,
    input logic [ SlotWidth-1:0]                 write_slot_i,
    input logic [NumClients-1:0]                 held_valid_i,
    input logic [NumClients-1:0][StripWidth-1:0] held_low_i,
    input logic [NumClients-1:0][StripWidth-1:0] held_high_i,
    input logic [NumClients-1:0][StripWidth-1:0] held_pos_i,
    input logic [NumClients-1:0]                 request_valid_i,
    input logic [NumClients-1:0]                 granted_i,
    input logic [NumClients-1:0][StripWidth-1:0] request_low_i,
    input logic [NumClients-1:0][StripWidth-1:0] request_high_i,
    input logic [NumClients-1:0][StripWidth-1:0] request_pos_i
);

  typedef logic [StripWidth-1:0] strip_t;

  logic [NumSlots-1:0] owned;
  logic [NumSlots-1:0] owned_q;
  logic [NumSlots-1:0] done_q;
  strip_t strip_q[NumSlots];
  logic clear_q;

  function automatic logic covers(strip_t value, strip_t low, strip_t high);
    return (value >= low) && (value <= high);
  endfunction

  // Completed slots that a held lock or a granted request reads
  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      owned[i] = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        if (held_valid_i[c] && !(request_valid_i[c] && (request_pos_i[c] < held_pos_i[c])) &&
            covers(
                strip_i[i], held_low_i[c], held_high_i[c]
            )) begin
          owned[i] = 1'b1;
        end
        if (granted_i[c] && covers(strip_i[i], request_low_i[c], request_high_i[c])) begin
          owned[i] = 1'b1;
        end
      end
      owned[i] = owned[i] && valid_i[i] && done_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      done_q  <= '0;
      clear_q <= 1'b0;
    end else begin
      owned_q <= owned;
      done_q  <= done_i & valid_i;
      clear_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    strip_q <= strip_i;
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off
  for (genvar i = 0; i < NumSlots; i++) begin : g_slot
    owned_slot_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(owned_q[i] && !clear_q) ||
        (valid_i[i] && done_i[i] && (strip_i[i] == strip_q[i]))));
    done_slot_unwritten : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(write_i && (write_slot_i == SlotWidth'(i))) || (valid_i[i] && !done_i[i])));
  end
  // verilog_format: on

`ifndef SYNTHESIS
  // A run without evictions next to held locks has not tested the ownership
  int unsigned owned_cycles;
  int unsigned evictions;

  initial begin
    owned_cycles = 0;
    evictions = 0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && (owned != '0)) owned_cycles <= owned_cycles + 1;
    if (rst_ni && !clear_q) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (done_q[i] && !(valid_i[i] && done_i[i] && (strip_i[i] == strip_q[i]))) begin
          evictions <= evictions + 1;
        end
      end
    end
  end

  final begin
    $display("kul_refwin_checker %m: %0d cycles with owned slots, %0d completed strips replaced",
             owned_cycles, evictions);
  end
`endif

endmodule
