// APB requester model
module kul_apb_master #(
    parameter type apb_req_t = kul_pkg::apb_req_t,
    parameter type apb_rsp_t = kul_pkg::apb_rsp_t,
    parameter int unsigned TimeoutCycles = 1000
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  // Wait states of the last transfer, for checks on the completer
  int unsigned last_waits = 0;
  int unsigned errors = 0;
  longint unsigned transfers = 0;

  // With noise set, every cycle between transfers carries random PADDR, PWRITE, PWDATA,
  // PSTRB and PPROT with PSEL low, and a read carries random PWDATA. The completer must
  // ignore all of it. Three noise addresses in four are word addresses of the register
  // window 0x000 to 0x0FC, the rest any 12-bit value.
  bit noise = 1'b0;
  longint unsigned noise_cycles = 0;
  int unsigned active = 0;

  initial apb_req_o = '0;

  function automatic logic [11:0] noise_addr();
    if ($urandom_range(3) != 0) return {4'h0, 6'($urandom), 2'b00};
    return 12'($urandom);
  endfunction

  function automatic logic [31:0] read_wdata();
    return noise ? 32'($urandom) : 32'h0;
  endfunction

  // One draw a falling edge. The transfer tasks also draw at the edge that ends a transfer,
  // because they may resume there after this block has run.
  realtime noise_time = -1.0;

  function automatic void drive_noise();
    if (!noise || apb_req_o.psel || noise_time == $realtime) return;
    apb_req_o.paddr = noise_addr();
    apb_req_o.pwrite = 1'($urandom);
    apb_req_o.pwdata = 32'($urandom);
    apb_req_o.pstrb = 4'($urandom);
    apb_req_o.pprot = 3'($urandom);
    noise_time = $realtime;
    noise_cycles++;
  endfunction

  always @(negedge clk_i) begin
    if (active == 0) drive_noise();
  end

  // The request changes at the falling edge so that the completer samples it cleanly.
  // Every transfer starts at the next falling edge and leaves the bus idle after it.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr,
                          input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
    active++;
    @(negedge clk_i);
    apb_req_o.paddr = addr;
    apb_req_o.pwrite = write;
    apb_req_o.pwdata = write ? wdata : read_wdata();
    apb_req_o.pstrb = write ? strb : 4'h0;
    apb_req_o.pprot = prot;
    apb_req_o.psel = 1'b1;
    apb_req_o.penable = 1'b0;
    @(negedge clk_i);
    apb_req_o.penable = 1'b1;
    last_waits = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni || apb_rsp_i.pready) break;
      last_waits++;
      if (last_waits > TimeoutCycles) begin
        errors++;
        $display("kul_apb_master: ERROR no PREADY at %h", addr);
        break;
      end
    end
    rdata  = apb_rsp_i.prdata;
    slverr = apb_rsp_i.pslverr;
    @(negedge clk_i);
    apb_req_o.psel = 1'b0;
    apb_req_o.penable = 1'b0;
    drive_noise();
    transfers++;
    active--;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, data, slverr);
  endtask

  // Reads of poll_addr back to back, two cycles each, until a bit of mask reads set, then
  // one read of next_addr that starts in the cycle after. polls is 0 when the limit ran out.
  task automatic read_until(input logic [11:0] poll_addr, input logic [31:0] mask,
                            input logic [11:0] next_addr, input int unsigned limit,
                            output logic [31:0] poll_data, output logic [31:0] next_data,
                            output int unsigned polls, output logic slverr);
    bit found = 1'b0;
    polls = 0;
    slverr = 1'b0;
    poll_data = '0;
    next_data = '0;
    active++;
    @(negedge clk_i);
    apb_req_o.paddr = poll_addr;
    apb_req_o.pwrite = 1'b0;
    apb_req_o.pwdata = read_wdata();
    apb_req_o.pstrb = 4'h0;
    apb_req_o.pprot = 3'b000;
    apb_req_o.psel = 1'b1;
    apb_req_o.penable = 1'b0;
    forever begin
      @(negedge clk_i);
      apb_req_o.penable = 1'b1;
      last_waits = 0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni || apb_rsp_i.pready) break;
        last_waits++;
        if (last_waits > TimeoutCycles) begin
          errors++;
          $display("kul_apb_master: ERROR no PREADY at %h", apb_req_o.paddr);
          break;
        end
      end
      slverr |= apb_rsp_i.pslverr;
      transfers++;
      if (found) begin
        next_data = apb_rsp_i.prdata;
        break;
      end
      poll_data = apb_rsp_i.prdata;
      polls++;
      found = (poll_data & mask) != 0;
      if (!found && polls >= limit) begin
        polls = 0;
        break;
      end

      // Next setup phase straight after the access phase, with PSEL held
      @(negedge clk_i);
      apb_req_o.paddr   = found ? next_addr : poll_addr;
      apb_req_o.pwdata  = read_wdata();
      apb_req_o.penable = 1'b0;
    end
    @(negedge clk_i);
    apb_req_o.psel = 1'b0;
    apb_req_o.penable = 1'b0;
    drive_noise();
    active--;
  endtask

  // Two writes back to back: the setup phase of the second falls in the cycle right after
  // the access phase of the first
  task automatic write_pair(input logic [11:0] first_addr, input logic [31:0] first_data,
                            input logic [11:0] second_addr, input logic [31:0] second_data,
                            output logic first_slverr, output logic second_slverr);
    logic [11:0] addrs[2] = '{first_addr, second_addr};
    logic [31:0] data[2] = '{first_data, second_data};
    logic slverrs[2];
    active++;
    @(negedge clk_i);
    for (int i = 0; i < 2; i++) begin
      apb_req_o.paddr = addrs[i];
      apb_req_o.pwrite = 1'b1;
      apb_req_o.pwdata = data[i];
      apb_req_o.pstrb = 4'hF;
      apb_req_o.pprot = 3'b000;
      apb_req_o.psel = 1'b1;
      apb_req_o.penable = 1'b0;
      @(negedge clk_i);
      apb_req_o.penable = 1'b1;
      last_waits = 0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni || apb_rsp_i.pready) break;
        last_waits++;
        if (last_waits > TimeoutCycles) begin
          errors++;
          $display("kul_apb_master: ERROR no PREADY at %h", addrs[i]);
          break;
        end
      end
      slverrs[i] = apb_rsp_i.pslverr;
      @(negedge clk_i);
      transfers++;
    end
    apb_req_o.psel = 1'b0;
    apb_req_o.penable = 1'b0;
    drive_noise();
    active--;
    first_slverr = slverrs[0];
    second_slverr = slverrs[1];
  endtask

  // Partial strobes and protection attributes, which the completer must ignore
  task automatic write_attr(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr, strb, prot);
  endtask

  task automatic read_attr(input logic [11:0] addr, input logic [2:0] prot,
                           output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, data, slverr, 4'h0, prot);
  endtask

endmodule
