// Memory behind one DMA read client, serving a byte image that the testbench fills
module kul_tb_rd_memory
  import kul_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  dma_rd_req_t req_i,
  output dma_rd_rsp_t rsp_o
);

  typedef struct {
    addr_t addr;
    int unsigned beats;
    longint unsigned due;
  } pending_t;

  // Knobs, set by the testbench
  int unsigned latency_min = 1;
  int unsigned latency_max = 80;
  int unsigned cmd_ready_percent = 70;
  int unsigned data_percent = 80;

  // Bytes outside the image read as 0xEE
  byte unsigned image[addr_t];

  pending_t pending[$];
  int unsigned beat_index = 0;
  longint unsigned cycle = 0;

  function automatic byte unsigned read_byte(addr_t addr);
    return image.exists(addr) ? image[addr] : 8'hEE;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      pending.delete();
      beat_index = 0;
    end else begin
      cycle++;
      if (req_i.cmd_valid && rsp_o.cmd_ready) begin
        pending.push_back('{req_i.cmd.addr, int'(req_i.cmd.len) + 1,
                            cycle + longint'(latency_min + ($urandom % (latency_max - latency_min
                            + 1)))});
      end
      rsp_o.cmd_ready <= ($urandom % 100) < cmd_ready_percent;

      if (rsp_o.data_valid && req_i.data_ready) begin
        beat_index++;
        if (beat_index == pending[0].beats) begin
          void'(pending.pop_front());
          beat_index = 0;
        end
      end
      if (!rsp_o.data_valid || req_i.data_ready) begin
        if (pending.size() != 0 && pending[0].due <= cycle &&
            ($urandom % 100) < data_percent) begin
          automatic addr_t addr = pending[0].addr + addr_t'(16 * beat_index);
          automatic beat_t data;
          for (int i = 0; i < 16; i++) data[8*i+:8] = read_byte(addr + addr_t'(i));
          rsp_o.data_valid <= 1'b1;
          rsp_o.data <= data;
          rsp_o.data_last <= (beat_index + 1 == pending[0].beats);
          rsp_o.data_err <= 1'b0;
        end else begin
          rsp_o.data_valid <= 1'b0;
        end
      end
    end
  end

endmodule
