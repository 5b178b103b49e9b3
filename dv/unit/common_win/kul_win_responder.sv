// Reference window model for the search and refine clients of kul_refwin
module kul_win_responder
  import kul_pkg::*;
#(
  // Strips either side of the locked column that a read may touch
  parameter int Reach = 4,
  parameter bit ChromaReads = 1'b0,
  parameter int Rows = 96,
  parameter int Cols = 128
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  win_req_t req_i,
  output win_rsp_t rsp_o,
  input  int       width_mbs_i,
  input  int       height_mbs_i,
  input  int       lock_delay_max_i,
  output int       read_errors_o
);

  // Reference planes, written by the testbench
  int luma[Rows][Cols];
  int cb[Rows/2][Cols/2];
  int cr[Rows/2][Cols/2];

  int lock_x;
  int lock_y;
  bit lock_held;
  int lock_wait;
  logic [WinRdLatency:0] pipe_valid;
  logic [WinRdLatency:0][WinPixels-1:0][7:0] pipe_data;

  function automatic int clampi(int lo, int hi, int v);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int luma_at(int x, int y);
    return luma[clampi(0, 16*height_mbs_i-1, y)][clampi(0, 16*width_mbs_i-1, x)];
  endfunction

  function automatic int chroma_at(bit red, int x, int y);
    int row = clampi(0, 8 * height_mbs_i - 1, y);
    int col = clampi(0, 8 * width_mbs_i - 1, x);
    return red ? cr[row][col] : cb[row][col];
  endfunction

  function automatic bit read_allowed(int col, int row, bit chroma);
    if (!lock_held || col < lock_x - Reach || col + 2 > lock_x + Reach) return 0;
    if (chroma) return ChromaReads && row >= 8 * lock_y - 17 && row <= 8 * lock_y + 24;
    return row >= 16 * lock_y - 35 && row <= 16 * lock_y + 50;
  endfunction

  initial begin
    read_errors_o = 0;
    lock_held = 0;
    lock_wait = -1;
    pipe_valid = '0;
    rsp_o = '0;
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      lock_held  = 0;
      lock_wait  = -1;
      pipe_valid = '0;
      rsp_o      = '0;
    end else begin
      // Read data, driven WinRdLatency edges after the request
      for (int s = WinRdLatency; s > 0; s--) begin
        pipe_valid[s] = pipe_valid[s-1];
        pipe_data[s]  = pipe_data[s-1];
      end
      pipe_valid[0] = req_i.rd_valid;
      if (pipe_valid[0]) begin
        int col;
        int row;
        col = int'(req_i.rd.col);
        row = int'(req_i.rd.row);
        if (!read_allowed(col, row, req_i.rd.chroma)) begin
          $display("ERROR: window read col %0d row %0d chroma %0d outside lock (%0d, %0d)", col,
                   row, req_i.rd.chroma, lock_x, lock_y);
          read_errors_o++;
        end
        for (int i = 0; i < WinPixels; i++) begin
          if (req_i.rd.chroma) pipe_data[0][i] = 8'(chroma_at(i[0], 8 * col + i / 2, row));
          else pipe_data[0][i] = 8'(luma_at(16 * col + i, row));
        end
      end
      rsp_o.rd_valid = pipe_valid[WinRdLatency];
      rsp_o.rd_data = pipe_valid[WinRdLatency] ? pipe_data[WinRdLatency] : 'x;

      // Lock grant after a random wait, taken at the next edge
      rsp_o.lock_ready = 1'b0;
      if (req_i.lock_valid) begin
        if (lock_wait < 0) begin
          lock_wait = (lock_delay_max_i > 0) ? $urandom_range(lock_delay_max_i) : 0;
        end
        if (lock_wait == 0) begin
          rsp_o.lock_ready = 1'b1;
          lock_held = 1;
          lock_x = int'(req_i.lock_x);
          lock_y = int'(req_i.lock_y);
          lock_wait = -1;
        end else begin
          lock_wait--;
        end
      end
    end
  end

endmodule
