// AXI4 memory subordinate model with random timing, reordering and error injection
//
// Storage is sparse, in 16-byte words, and unwritten bytes read as 0.
// Tasks: load_file / dump_file move a pitched region between a file and memory,
//   write_byte / read_byte (function) give single-byte access, set_read_latency,
//   set_write_latency, set_ready_percent, set_gap_percent, set_error_range,
//   set_error_response, set_interleave and set_quiet (all ready, no gap) change the timing,
//   and reseed restarts the random sequence.
// Plusargs, read once at time 0 with the prefix of parameter PlusPrefix ("axi_"):
//   +axi_rdlat=N or +axi_rdlat_min/+axi_rdlat_max, +axi_wrlat_min/+axi_wrlat_max,
//   +axi_ready=PERCENT, +axi_gap=PERCENT, +axi_interleave=0/1, +axi_quiet,
//   +axi_err_lo=HEX +axi_err_hi=HEX (error range, end exclusive), +axi_err_resp=2 or 3
//   (SLVERR, the default, or DECERR), +axi_seed=N.
// Asserting rst_ni drops every outstanding transaction and holds all valid and ready low.
module kul_axi_mem #(
    parameter type axi_req_t = kul_pkg::axi_req_t,
    parameter type axi_rsp_t = kul_pkg::axi_rsp_t,
    parameter int unsigned DataWidth = kul_pkg::AxiDataWidth,
    parameter int unsigned IdWidth = kul_pkg::AxiIdWidth,
    parameter int unsigned Seed = 1,
    parameter string PlusPrefix = "axi_"
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned WordShift = $clog2(StrbWidth);
  localparam int unsigned NumIds = 2 ** IdWidth;

  typedef logic [DataWidth-1:0] data_t;
  typedef longint unsigned addr_t;

  typedef struct {
    logic [IdWidth-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned size;
    logic error;
    longint unsigned due;
  } burst_t;

  typedef struct {
    data_t data;
    logic [StrbWidth-1:0] strb;
    logic last;
  } w_beat_t;

  // Sparse storage
  data_t mem[addr_t];

  // Timing knobs
  int unsigned rd_lat_min = 4;
  int unsigned rd_lat_max = 40;
  int unsigned wr_lat_min = 2;
  int unsigned wr_lat_max = 20;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 20;
  bit interleave = 1'b1;
  int unsigned max_reads = 64;
  int unsigned max_writes = 32;
  int unsigned max_w_beats = 256;
  addr_t err_lo = 0;
  addr_t err_hi = 0;
  logic [1:0] err_resp = kul_pkg::AxiRespSlvErr;

  // Statistics
  longint unsigned cycle = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned error_bursts = 0;
  int unsigned protocol_errors = 0;

  // Transaction state
  burst_t rd_q[NumIds][$];
  int unsigned rd_count = 0;
  int unsigned rd_beat[NumIds];
  int rd_current = -1;
  burst_t aw_q[$];
  w_beat_t w_q[$];
  int unsigned w_beat = 0;
  burst_t b_q[NumIds][$];
  int unsigned b_count = 0;

  // Outputs
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic r_valid_q;
  logic [IdWidth-1:0] r_id_q;
  data_t r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic b_valid_q;
  logic [IdWidth-1:0] b_id_q;
  logic [1:0] b_resp_q;

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_ready_q;
    axi_rsp_o.w_ready = w_ready_q;
    axi_rsp_o.ar_ready = ar_ready_q;
    axi_rsp_o.r_valid = r_valid_q;
    axi_rsp_o.r.id = r_id_q;
    axi_rsp_o.r.data = r_data_q;
    axi_rsp_o.r.resp = r_resp_q;
    axi_rsp_o.r.last = r_last_q;
    axi_rsp_o.b_valid = b_valid_q;
    axi_rsp_o.b.id = b_id_q;
    axi_rsp_o.b.resp = b_resp_q;
  end

  // Random source
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  // Byte access for the testbench
  function automatic logic [7:0] read_byte(addr_t addr);
    addr_t word = addr >> WordShift;
    int unsigned lane = int'(addr % StrbWidth);
    if (!mem.exists(word)) return 8'h00;
    return mem[word][8*lane+:8];
  endfunction

  task automatic write_byte(addr_t addr, logic [7:0] value);
    addr_t word = addr >> WordShift;
    int unsigned lane = int'(addr % StrbWidth);
    data_t data = mem.exists(word) ? mem[word] : '0;
    data[8*lane+:8] = value;
    mem[word] = data;
  endtask

  // Load rows of row_bytes from a file at file_offset into memory at addr with a pitch
  task automatic load_file(string path, longint unsigned file_offset, addr_t addr,
                           int unsigned row_bytes, int unsigned rows, int unsigned pitch,
                           output bit ok);
    int fd;
    int value;
    ok = 1'b0;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("kul_axi_mem: cannot open %s", path);
      return;
    end
    if ($fseek(fd, file_offset, 0) != 0) begin
      $fclose(fd);
      return;
    end
    for (int unsigned row = 0; row < rows; row++) begin
      for (int unsigned col = 0; col < row_bytes; col++) begin
        value = $fgetc(fd);
        if (value < 0) begin
          $display("kul_axi_mem: %s ends early", path);
          $fclose(fd);
          return;
        end
        write_byte(addr + addr_t'(row) * pitch + col, value[7:0]);
      end
    end
    $fclose(fd);
    ok = 1'b1;
  endtask

  // Append rows of row_bytes read from memory at addr with a pitch to an open file
  task automatic dump_file(int fd, addr_t addr, int unsigned row_bytes, int unsigned rows,
                           int unsigned pitch);
    for (int unsigned row = 0; row < rows; row++) begin
      for (int unsigned col = 0; col < row_bytes; col++) begin
        $fwrite(fd, "%c", read_byte(addr + addr_t'(row) * pitch + col));
      end
    end
  endtask

  // Knobs
  task automatic set_read_latency(int unsigned low, int unsigned high);
    rd_lat_min = low;
    rd_lat_max = high;
  endtask

  task automatic set_write_latency(int unsigned low, int unsigned high);
    wr_lat_min = low;
    wr_lat_max = high;
  endtask

  task automatic set_ready_percent(int unsigned percent);
    ready_percent = percent;
  endtask

  task automatic set_gap_percent(int unsigned percent);
    gap_percent = percent;
  endtask

  task automatic set_interleave(bit enable);
    interleave = enable;
  endtask

  task automatic set_quiet();
    ready_percent = 100;
    gap_percent   = 0;
  endtask

  task automatic reseed(int unsigned seed);
    rng_state = (Seed * 32'h9E37_79B9) ^ (seed * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (rng_state == 0) rng_state = 1;
  endtask

  task automatic set_error_range(addr_t low, addr_t high);
    err_lo = low;
    err_hi = high;
  endtask

  task automatic set_error_response(logic [1:0] resp);
    err_resp = resp;
  endtask

  function automatic bit hits_error(addr_t addr, int unsigned len, int unsigned size);
    addr_t last = addr + addr_t'(len + 1) * (addr_t'(1) << size) - 1;
    return (err_hi > err_lo) && (addr < err_hi) && (last >= err_lo);
  endfunction

  function automatic addr_t beat_addr(burst_t burst, int unsigned beat);
    addr_t bytes = addr_t'(1) << burst.size;
    addr_t aligned = burst.addr & ~(bytes - 1);
    return (beat == 0) ? burst.addr : aligned + addr_t'(beat) * bytes;
  endfunction

  function automatic data_t read_beat(burst_t burst, int unsigned beat);
    addr_t addr = beat_addr(burst, beat);
    addr_t word = addr >> WordShift;
    return mem.exists(word) ? mem[word] : '0;
  endfunction

  task automatic write_beat(burst_t burst, int unsigned beat, data_t data,
                            logic [StrbWidth-1:0] strb);
    addr_t addr = beat_addr(burst, beat);
    addr_t word = addr >> WordShift;
    addr_t bytes = addr_t'(1) << burst.size;
    addr_t lane_lo = addr % StrbWidth;
    addr_t lane_hi = ((addr & ~(bytes - 1)) % StrbWidth) + bytes;
    data_t merged = mem.exists(word) ? mem[word] : '0;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      if (strb[lane] && lane >= lane_lo && lane < lane_hi) merged[8*lane+:8] = data[8*lane+:8];
    end
    mem[word] = merged;
  endtask

  // Plusargs
  initial begin
    int unsigned value;
    int unsigned seed_mix;
    seed_mix = 0;
    void'($value$plusargs({PlusPrefix, "seed=%d"}, seed_mix));
    rng_state = (Seed * 32'h9E37_79B9) ^ (seed_mix * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (rng_state == 0) rng_state = 1;
    if ($value$plusargs({PlusPrefix, "rdlat=%d"}, value)) begin
      rd_lat_min = value;
      rd_lat_max = value;
    end
    if ($value$plusargs({PlusPrefix, "rdlat_min=%d"}, value)) rd_lat_min = value;
    if ($value$plusargs({PlusPrefix, "rdlat_max=%d"}, value)) rd_lat_max = value;
    if ($value$plusargs({PlusPrefix, "wrlat_min=%d"}, value)) wr_lat_min = value;
    if ($value$plusargs({PlusPrefix, "wrlat_max=%d"}, value)) wr_lat_max = value;
    if ($value$plusargs({PlusPrefix, "ready=%d"}, value)) ready_percent = value;
    if ($value$plusargs({PlusPrefix, "gap=%d"}, value)) gap_percent = value;
    if ($value$plusargs({PlusPrefix, "interleave=%d"}, value)) interleave = value[0];
    if ($test$plusargs({PlusPrefix, "quiet"})) set_quiet();
    void'($value$plusargs({PlusPrefix, "err_lo=%h"}, err_lo));
    void'($value$plusargs({PlusPrefix, "err_hi=%h"}, err_hi));
    if ($value$plusargs({PlusPrefix, "err_resp=%d"}, value)) err_resp = 2'(value);
  end

  // Pick the ID whose head burst is due, at random among those
  function automatic int pick_read();
    int candidates[$];
    for (int id = 0; id < NumIds; id++) begin
      if (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle + 1) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random()%candidates.size()];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    for (int id = 0; id < NumIds; id++) begin
      if (b_q[id].size() != 0 && b_q[id][0].due <= cycle + 1) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[next_random()%candidates.size()];
  endfunction

  task automatic drop_all();
    for (int id = 0; id < NumIds; id++) begin
      rd_q[id].delete();
      b_q[id].delete();
      rd_beat[id] = 0;
    end
    aw_q.delete();
    w_q.delete();
    rd_count = 0;
    b_count = 0;
    rd_current = -1;
    w_beat = 0;
  endtask

  // Channel engine
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_all();
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_data_q <= '0;
      r_resp_q <= '0;
      r_last_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      cycle++;

      // Address handshakes
      if (axi_req_i.ar_valid && ar_ready_q) begin
        burst_t burst;
        burst.id = axi_req_i.ar.id;
        burst.addr = addr_t'(axi_req_i.ar.addr);
        burst.len = int'(axi_req_i.ar.len);
        burst.size = int'(axi_req_i.ar.size);
        burst.error = hits_error(burst.addr, burst.len, burst.size);
        burst.due = cycle + random_range(rd_lat_min, rd_lat_max);
        rd_q[burst.id].push_back(burst);
        rd_count++;
        read_bursts++;
        if (burst.error) error_bursts++;
      end
      if (axi_req_i.aw_valid && aw_ready_q) begin
        burst_t burst;
        burst.id = axi_req_i.aw.id;
        burst.addr = addr_t'(axi_req_i.aw.addr);
        burst.len = int'(axi_req_i.aw.len);
        burst.size = int'(axi_req_i.aw.size);
        burst.error = hits_error(burst.addr, burst.len, burst.size);
        burst.due = 0;
        aw_q.push_back(burst);
        write_bursts++;
        if (burst.error) error_bursts++;
      end
      if (axi_req_i.w_valid && w_ready_q) begin
        w_beat_t beat;
        beat.data = axi_req_i.w.data;
        beat.strb = axi_req_i.w.strb;
        beat.last = axi_req_i.w.last;
        w_q.push_back(beat);
      end

      // Write data into memory once its address is known
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic burst_t burst = aw_q[0];
        if (!burst.error) write_beat(burst, w_beat, w_q[0].data, w_q[0].strb);
        if (w_q[0].last != (w_beat == burst.len)) begin
          protocol_errors++;
          $display("kul_axi_mem: ERROR WLAST %0d on beat %0d of a %0d-beat burst", w_q[0].last,
                   w_beat, burst.len + 1);
        end
        void'(w_q.pop_front());
        if (w_beat == burst.len) begin
          burst.due = cycle + random_range(wr_lat_min, wr_lat_max);
          b_q[burst.id].push_back(burst);
          b_count++;
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Read data
      if (r_valid_q && axi_req_i.r_ready) begin
        rd_beat[rd_current]++;
        if (r_last_q) begin
          void'(rd_q[rd_current].pop_front());
          rd_beat[rd_current] = 0;
          rd_count--;
          rd_current = -1;
        end else if (interleave) begin
          rd_current = -1;
        end
        r_valid_q <= 1'b0;
      end
      if (!r_valid_q || axi_req_i.r_ready) begin
        automatic int id = rd_current;
        if (id < 0) id = pick_read();
        if (id >= 0 && !chance(gap_percent)) begin
          automatic burst_t burst = rd_q[id][0];
          rd_current = id;
          r_valid_q <= 1'b1;
          r_id_q <= burst.id;
          r_data_q <= burst.error ? '0 : read_beat(burst, rd_beat[id]);
          r_resp_q <= burst.error ? err_resp : kul_pkg::AxiRespOkay;
          r_last_q <= (rd_beat[id] == burst.len);
        end else begin
          r_valid_q <= 1'b0;
        end
      end

      // Write responses
      if (b_valid_q && axi_req_i.b_ready) begin
        void'(b_q[b_id_q].pop_front());
        b_count--;
        b_valid_q <= 1'b0;
      end
      if (!b_valid_q || axi_req_i.b_ready) begin
        automatic int id = pick_write_response();
        if (id >= 0 && !chance(gap_percent)) begin
          b_valid_q <= 1'b1;
          b_id_q <= b_q[id][0].id;
          b_resp_q <= b_q[id][0].error ? err_resp : kul_pkg::AxiRespOkay;
        end else begin
          b_valid_q <= 1'b0;
        end
      end

      // Ready for the next cycle
      ar_ready_q <= (rd_count < max_reads) && chance(ready_percent);
      aw_ready_q <= (aw_q.size() + b_count < max_writes) && chance(ready_percent);
      w_ready_q  <= (w_q.size() < max_w_beats) && chance(ready_percent);
    end
  end

endmodule
