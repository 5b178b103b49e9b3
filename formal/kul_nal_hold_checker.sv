// Order, acceptance and occupancy properties of kul_nal_hold, for the proof and the kul_nal
// testbench. A reference count of accepted and pending items places every write, and the
// write marked by track_i is followed to the output and compared there.
module kul_nal_hold_checker #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 2,
    localparam int unsigned OutDepth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + OutDepth + 1) + 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_i,
    input logic [Width-1:0] in_data_i,
    input logic             in_keep_i,
    input logic             accept_i,
    input logic             rollback_i,
    input logic             out_valid_i,
    input logic             out_ready_i,
    input logic [Width-1:0] out_data_i,
    input logic             empty_i,
    input logic             track_i
);

  typedef logic [CountWidth-1:0] count_t;

  logic write;
  logic pop;
  logic commit_write;
  count_t accepted_q;
  count_t pending_q;
  logic tracking_q;
  logic tracked_accepted_q;
  count_t ahead_q;
  logic [Width-1:0] tracked_q;
  logic held_q;
  logic [Width-1:0] held_data_q;

  assign write = in_valid_i && in_ready_i && !rollback_i;
  assign pop = out_valid_i && out_ready_i;
  assign commit_write = write && (in_keep_i || accept_i);

  // Accepted items not yet read out, and written items not yet accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      pending_q  <= '0;
    end else if (rollback_i) begin
      accepted_q <= accepted_q - count_t'(pop);
      pending_q  <= '0;
    end else if (commit_write || accept_i) begin
      accepted_q <= accepted_q + pending_q + count_t'(write) - count_t'(pop);
      pending_q  <= '0;
    end else begin
      accepted_q <= accepted_q - count_t'(pop);
      pending_q  <= pending_q + count_t'(write);
    end
  end

  // Tracked item and the items still ahead of it. A rollback before its acceptance drops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_accepted_q <= 1'b0;
      ahead_q <= '0;
    end else if (write && track_i && !tracking_q) begin
      tracking_q <= 1'b1;
      tracked_accepted_q <= commit_write;
      ahead_q <= accepted_q + pending_q - count_t'(pop);
    end else if (tracking_q) begin
      if (rollback_i && !tracked_accepted_q) begin
        tracking_q <= 1'b0;
      end else if (pop && (ahead_q == '0)) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - count_t'(pop);
        if (commit_write || accept_i) tracked_accepted_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write && track_i && !tracking_q) begin
      tracked_q <= in_data_i;
    end
  end

  // Head offered and not taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= out_valid_i && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= out_data_i;
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off

  // Only accepted items leave, and nothing is held past the store and the output queue
  only_accepted_out : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!out_valid_i || (accepted_q != '0)));
  no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(accepted_q) + 32'(pending_q) <= Depth + OutDepth - 1));
  empty_when_drained : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (empty_i == ((accepted_q == '0) && (pending_q == '0))));
  head_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!held_q || (out_valid_i && (out_data_i == held_data_q))));

  // Order: the tracked item leaves after exactly the items placed before it
  tracked_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tracking_q || (ahead_q < accepted_q + pending_q)));
  tracked_accepted_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && tracked_accepted_q) || (ahead_q < accepted_q)));
  tracked_at_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && (ahead_q == '0) && out_valid_i) || (out_data_i == tracked_q)));

  // verilog_format: on

`ifndef SYNTHESIS
  // A run that never follows an item to the output has checked nothing of the order
  int unsigned tracked_out;
  int unsigned rollbacks;

  always_ff @(posedge clk_i) begin
    if (rst_ni && tracking_q && (ahead_q == '0) && pop) tracked_out <= tracked_out + 1;
    if (rst_ni && rollback_i && (pending_q != '0)) rollbacks <= rollbacks + 1;
  end

  initial begin
    tracked_out = 0;
    rollbacks   = 0;
  end

  final begin
    $display("kul_nal_hold_checker %m: %0d tracked items out, %0d rollbacks", tracked_out,
             rollbacks);
    if (tracked_out == 0) $error("kul_nal_hold_checker %m: no tracked item reached the output");
  end
`endif

endmodule
