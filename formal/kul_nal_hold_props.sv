// kul_nal_hold with free inputs under the properties of kul_nal_hold_checker. A rollback
// comes alone, as in kul_nal.
module kul_nal_hold_props #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             in_keep_i,
    input logic             accept_i,
    input logic             rollback_i,
    input logic             out_ready_i,
    input logic             track_i
);

  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic empty;

  kul_nal_hold #(
      .Depth(Depth),
      .Width(Width)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .in_keep_i  (in_keep_i),
      .accept_i   (accept_i),
      .rollback_i (rollback_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .empty_o    (empty)
  );

  kul_nal_hold_checker #(
      .Depth(Depth),
      .Width(Width)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready),
      .in_data_i  (in_data_i),
      .in_keep_i  (in_keep_i),
      .accept_i   (accept_i),
      .rollback_i (rollback_i),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_i (out_data),
      .empty_i    (empty),
      .track_i    (track_i)
  );

  // Environment: reset first, and a rollback with no write or accept beside it
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rollback_i) begin
      assume (!in_valid_i && !accept_i);
    end
  end

  // A tracked item that waited behind a full store and a rollback, and its exit
  logic rolled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rolled_q <= 1'b0;
    end else if (rollback_i && (u_check.pending_q != '0)) begin
      rolled_q <= 1'b1;
    end
  end

  // verilog_format: off
  full_store : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (rolled_q && !in_ready && u_check.tracking_q));
  tracked_out_after_rollback : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (rolled_q && u_check.tracking_q && (u_check.ahead_q == '0) && out_valid && out_ready_i));
  // verilog_format: on

endmodule
