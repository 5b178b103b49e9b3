// Order and occupancy properties of one kul_fifo, shared by the testbench and the proofs.
// track_i marks a push whose entry is followed to the output. The properties need that
// entry's data to differ from every other entry in the FIFO with it.
module kul_fifo_checker #(
  parameter type data_t = logic [31:0],
  parameter int unsigned Depth = 2,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  clear_i,
  input logic                  in_valid_i,
  input logic                  in_ready_i,
  input data_t                 in_data_i,
  input logic                  out_valid_i,
  input logic                  out_ready_i,
  input data_t                 out_data_i,
  input logic [CountWidth-1:0] count_i,
  input logic                  track_i
);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_q;
  logic tracking_q;
  logic seen_q;
  logic [CountWidth-1:0] ahead_q;
  data_t tracked_q;
  logic held_q;
  data_t held_data_q;

  assign push = in_valid_i && in_ready_i;
  assign pop = out_valid_i && out_ready_i;

  // Entry count from the handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      count_q <= CountWidth'(32'(count_q) + 32'(push) - 32'(pop));
    end
  end

  // Tracked entry and the entries still ahead of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      seen_q <= 1'b0;
      ahead_q <= '0;
    end else if (clear_i) begin
      tracking_q <= 1'b0;
      seen_q <= 1'b0;
      ahead_q <= '0;
    end else if (push && track_i && !tracking_q) begin
      tracking_q <= 1'b1;
      seen_q <= 1'b1;
      ahead_q <= CountWidth'(32'(count_q) - 32'(pop));
    end else if (tracking_q && pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - CountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && track_i && !tracking_q) begin
      tracked_q <= in_data_i;
    end
  end

  // Head offered and not taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= out_valid_i && !out_ready_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= out_data_i;
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off

  // Occupancy
  count_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_i == count_q));
  count_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(count_i) <= Depth));
  ready_when_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_ready_i == (32'(count_i) != Depth)));
  valid_when_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_i == (count_i != '0)));
  head_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!held_q || (out_valid_i && (out_data_i == held_data_q))));

  // Order: the tracked entry leaves after exactly the entries pushed before it
  tracked_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tracking_q || (ahead_q < count_i)));
  tracked_at_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && (ahead_q == '0)) || (out_valid_i && (out_data_i == tracked_q))));
  no_early_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && (ahead_q != '0) && out_valid_i && (out_data_i == tracked_q))));
  no_late_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(seen_q && !tracking_q && out_valid_i && (out_data_i == tracked_q))));
  // verilog_format: on

endmodule
