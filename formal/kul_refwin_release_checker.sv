// Release bound of kul_refwin, for the proof and the testbench. A fetch that track_i picks
// must complete its strip within Bound cycles of picking the slot, unless a picture start
// empties the window, as long as the DMA takes each command within CmdWait cycles and
// ends the oldest command within BeatWait cycles of the one before. A fetch during which
// the DMA was slower is not checked.
module kul_refwin_release_checker #(
    parameter  int unsigned NumSlots   = 12,
    parameter  int unsigned CmdWait    = 2,
    parameter  int unsigned BeatWait   = 2,
    parameter  int unsigned TrackDepth = 16,
    localparam int unsigned SlotWidth  = $clog2(NumSlots),
    // Three cycles to the luma command, a wait for tracking room and for the DMA at each
    // command, and at most TrackDepth commands to end before the chroma command
    localparam int unsigned Bound      = 3 + 2 * (BeatWait + CmdWait) + TrackDepth * BeatWait,
    localparam int unsigned WaitWidth  = $clog2(BeatWait + CmdWait + 2),
    localparam int unsigned AgeWidth   = $clog2(Bound + 2)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 allocate_i,
    input logic [SlotWidth-1:0] slot_i,
    input logic [ NumSlots-1:0] done_i,
    input logic                 cmd_valid_i,
    input logic                 cmd_ready_i,
    input logic                 head_valid_i,
    input logic                 head_end_i,
    input logic                 track_i
);

  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [AgeWidth-1:0] age_t;

  // DMA waits: a command not taken, and the oldest command not ended
  wait_t cmd_wait_q;
  wait_t head_wait_q;
  logic  cmd_late;
  logic  head_late;

  assign cmd_late  = cmd_valid_i && !cmd_ready_i && (cmd_wait_q >= wait_t'(CmdWait - 1));
  assign head_late = head_valid_i && !head_end_i && (head_wait_q >= wait_t'(BeatWait - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q  <= '0;
      head_wait_q <= '0;
    end else begin
      if (cmd_valid_i && !cmd_ready_i) begin
        if (!cmd_late) cmd_wait_q <= cmd_wait_q + wait_t'(1);
      end else begin
        cmd_wait_q <= '0;
      end
      if (head_valid_i && !head_end_i) begin
        if (!head_late) head_wait_q <= head_wait_q + wait_t'(1);
      end else begin
        head_wait_q <= '0;
      end
    end
  end

  // Tracked fetch
  logic tracking_q;
  logic slow_q;
  logic [SlotWidth-1:0] slot_q;
  age_t age_q;
  logic completed;

  assign completed = tracking_q && done_i[slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      slow_q <= 1'b0;
      slot_q <= '0;
      age_q <= '0;
    end else if (!tracking_q) begin
      if (allocate_i && track_i) begin
        tracking_q <= 1'b1;
        slow_q <= 1'b0;
        slot_q <= slot_i;
        age_q <= '0;
      end
    end else if (clear_i || completed) begin
      tracking_q <= 1'b0;
    end else begin
      if (cmd_late || head_late) slow_q <= 1'b1;
      if (age_q <= age_t'(Bound)) age_q <= age_q + age_t'(1);
    end
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off
  strip_released : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tracking_q || slow_q || (age_q <= age_t'(Bound))));
  // verilog_format: on

`ifndef SYNTHESIS
  // A run whose fetches all met a slow DMA has checked nothing of the bound
  int unsigned checked;
  int unsigned slow;

  initial begin
    checked = 0;
    slow = 0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && completed) begin
      if (slow_q) slow <= slow + 1;
      else checked <= checked + 1;
    end
  end

  final begin
    $display("kul_refwin_release_checker %m: %0d fetches within %0d cycles checked, %0d slow",
             checked, Bound, slow);
  end
`endif

endmodule
