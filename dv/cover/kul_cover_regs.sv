// Cover points of the register file, bound into kul_regs
module kul_cover_regs (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       busy_i,
    input logic       stopping_i,
    input logic       abort_req_i,
    input logic       error_stop_i,
    input logic [6:0] irq_event_i
);

  // Stops
  abort_while_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_req_i && busy_i && !stopping_i);
  abort_while_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_req_i && !busy_i);
  abort_while_stopping :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_req_i && stopping_i);
  error_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_stop_i && !abort_req_i);

  // Interrupt events, in IRQ_STATUS bit order
  irq_pic_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[0]);
  irq_cpb_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[1]);
  irq_dma_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[2]);
  irq_cmd_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[3]);
  irq_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[4]);
  irq_slice_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[5]);
  irq_ring_level :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_event_i[6]);

endmodule
