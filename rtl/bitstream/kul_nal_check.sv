// Slice size check and byte packing of kul_nal items. Each item goes to the size
// tracker and to the item queue, and at a check the tracker gives the size of the slice
// as if it closed there. An accepted check releases the macroblock's items to the packer,
// and a rejected one rolls the queue and the tracker back to the last accepted check.
module kul_nal_check
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
#(
  parameter int unsigned RunWidth = 17
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  item_valid_i,
  output logic                  item_ready_o,
  input  nal_item_t             item_i,
  input  logic                  check_i,
  input  logic                  first_mb_i,
  input  logic      [15:0]      slice_max_i,
  input  logic                  stop_i,
  input  logic                  drop_i,
  output logic                  accept_o,
  output logic                  reject_o,
  output logic      [ 2:0]      bit_pos_o,
  output logic                  bytes_valid_o,
  input  logic                  bytes_ready_i,
  output logic      [ 3:0]      bytes_count_o,
  output logic      [ 7:0][7:0] bytes_o,
  output logic      [ 2:0]      bytes_ctl_o,
  output logic                  hold_empty_o,
  output logic                  pack_idle_o
);

  localparam int unsigned HoldWidth = 3 + 32 + 6;

  logic size_ready;
  logic size_valid;
  logic [31:0] size;
  logic hold_ready;
  logic to_size;
  logic to_hold;
  logic fits;
  logic rollback;

  // Routing by control
  assign to_size = (item_i.ctl == CtlData) || (item_i.ctl == CtlNalStart) ||
      (item_i.ctl == CtlCheck);
  assign to_hold = (item_i.ctl != CtlCheck);
  assign item_ready_o = (!to_size || size_ready) && (!to_hold || hold_ready);

  // Decision
  assign fits = (slice_max_i == '0) || (size <= 32'(slice_max_i)) || first_mb_i;
  assign accept_o = check_i && size_valid && fits && !stop_i;
  assign reject_o = check_i && size_valid && !fits && !stop_i;
  assign rollback = reject_o || drop_i;

  kul_nal_size u_size (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (item_valid_i && to_size && (!to_hold || hold_ready)),
      .in_ready_o  (size_ready),
      .in_kind_i   ((item_i.ctl == CtlCheck) ? 2'd2 : (item_i.ctl == CtlNalStart) ? 2'd1 : 2'd0),
      .in_bits_i   (item_i.bits),
      .in_len_i    (item_i.len),
      .in_run_i    (item_i.bits[RunWidth-1:0]),
      .size_valid_o(size_valid),
      .size_o      (size),
      .accept_i    (accept_o),
      .restore_i   (reject_o),
      .bit_pos_o   (bit_pos_o)
  );

  // Accepted items
  logic held_valid;
  logic held_ready;
  logic [HoldWidth-1:0] held_data;
  logic [2:0] pack_ctl;
  logic [31:0] pack_bits;
  logic [5:0] pack_len;

  kul_nal_hold #(
      .Depth(256),
      .Width(HoldWidth)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (item_valid_i && to_hold && (!to_size || size_ready)),
      .in_ready_o (hold_ready),
      .in_data_i  ({item_i.ctl, item_i.bits, item_i.len}),
      .in_keep_i  (item_i.keep),
      .accept_i   (accept_o),
      .rollback_i (rollback),
      .out_valid_o(held_valid),
      .out_ready_i(held_ready),
      .out_data_o (held_data),
      .empty_o    (hold_empty_o)
  );

  assign {pack_ctl, pack_bits, pack_len} = held_data;

  // Bytes
  kul_nal_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (held_valid),
      .in_ready_o (held_ready),
      .in_ctl_i   (pack_ctl),
      .in_bits_i  (pack_bits),
      .in_len_i   (pack_len),
      .out_valid_o(bytes_valid_o),
      .out_ready_i(bytes_ready_i),
      .out_count_o(bytes_count_o),
      .out_bytes_o(bytes_o),
      .out_ctl_o  (bytes_ctl_o),
      .idle_o     (pack_idle_o)
  );

`ifndef SYNTHESIS
  decision_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(accept_o && rollback))
  else $error("kul_nal_check: accept and rollback at once");
  rollback_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |-> !item_valid_i)
  else $error("kul_nal_check: rollback with an item waiting");
`endif

endmodule
