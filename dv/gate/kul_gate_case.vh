// Common part of the netlist case testbenches, included in the module body

  // Register map
  localparam [11:0] RegId = 12'h000;
  localparam [11:0] RegCtrl = 12'h004;
  localparam [11:0] RegStatus = 12'h008;
  localparam [11:0] RegIrqStatus = 12'h00C;
  localparam [11:0] RegIrqEnable = 12'h010;
  localparam [11:0] RegError = 12'h014;
  localparam [11:0] RegPicSize = 12'h020;
  localparam [11:0] RegSrcPitch = 12'h024;
  localparam [11:0] RegRcCtrl = 12'h028;
  localparam [11:0] RegBitrate = 12'h02C;
  localparam [11:0] RegCpbSize = 12'h030;
  localparam [11:0] RegFrameRate = 12'h034;
  localparam [11:0] RegSliceMax = 12'h038;
  localparam [11:0] RegDeblock = 12'h03C;
  localparam [11:0] RegSrcLumaLo = 12'h040;
  localparam [11:0] RegSrcLumaHi = 12'h044;
  localparam [11:0] RegSrcChromaLo = 12'h048;
  localparam [11:0] RegSrcChromaHi = 12'h04C;
  localparam [11:0] RegReconLo = 12'h050;
  localparam [11:0] RegReconHi = 12'h054;
  localparam [11:0] RegRefLo = 12'h058;
  localparam [11:0] RegRefHi = 12'h05C;
  localparam [11:0] RegFrameCtrl = 12'h060;
  localparam [11:0] RegRingBaseLo = 12'h070;
  localparam [11:0] RegRingBaseHi = 12'h074;
  localparam [11:0] RegRingSize = 12'h078;
  localparam [11:0] RegRingWrPtr = 12'h07C;
  localparam [11:0] RegRingRdPtr = 12'h080;
  localparam [11:0] RegDoneBytes = 12'h090;
  localparam [11:0] RegDoneOffset = 12'h094;
  localparam [11:0] RegDoneInfo = 12'h098;
  localparam [11:0] RegPerfCycles = 12'h0A0;
  localparam [11:0] RegPerfMbs = 12'h0A4;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #5 clk = ~clk;

  integer cycle = 0;
  always @(posedge clk) cycle = cycle + 1;

  // Flattened APB structs: apb_req {paddr, pprot, psel, penable, pwrite, pwdata, pstrb},
  // apb_rsp {pready, prdata, pslverr}
  reg [11:0] paddr = 12'h0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  wire [53:0] apb_req = {paddr, 3'b000, psel, penable, pwrite, pwdata, pstrb};
  wire [33:0] apb_rsp;
  wire pready = apb_rsp[33];
  wire [31:0] prdata = apb_rsp[32:1];
  wire pslverr = apb_rsp[0];

  // Errors and files
  integer errors = 0;
  integer log_fd = 0;
  integer stream_fd = 0;
  reg [8*512-1:0] case_path;
  reg [8*512-1:0] input_path;
  reg [8*512-1:0] out_dir;
  reg [8*200-1:0] text;

  // Case file. Each testbench takes the keys beyond the picture settings in its own
  // take_case_key and checks the settings in check_case.
  integer width = 0;
  integer height = 0;
  integer frames = 0;
  integer qp = 26;

  // First character of a string held right-aligned in a vector
  function [7:0] first_char(input [8*64-1:0] word);
    integer n;
    begin
      first_char = 8'h00;
      for (n = 0; n < 64; n = n + 1) begin
        if (word[8*n+:8] != 8'h00) first_char = word[8*n+:8];
      end
    end
  endfunction

  task read_case(output ok);
    integer fd;
    integer count;
    integer value;
    reg known;
    reg [8*1024-1:0] line;
    reg [8*64-1:0] key;
    begin
      ok = 1'b0;
      fd = $fopen(case_path, "r");
      if (fd == 0) begin
        fail("cannot read the case");
      end else begin
        while ($fgets(
            line, fd
        ) > 0) begin
          key   = "";
          value = 0;
          count = $sscanf(line, "%s %d", key, value);
          if (count < 1 || key == "" || first_char(key) == "#") begin
          end else if (key == "width") width = value;
          else if (key == "height") height = value;
          else if (key == "frames") frames = value;
          else if (key == "qp") qp = value;
          else begin
            take_case_key(line, key, value, known);
            if (!known) fail({"case key not handled by the netlist testbench: ", key});
          end
        end
        $fclose(fd);
        ok = 1'b1;
      end
    end
  endtask

  // APB, with the request changed at the falling edge. Every output of the netlist is read
  // one time unit after the falling edge, not at the rising edge, because its flops change
  // in the same time step as the rising edge and the order against the testbench is free.
  reg [31:0] read_data;
  reg read_error;

  task apb(input write, input [11:0] addr, input [31:0] data);
    integer waits;
    begin
      @(negedge clk);
      paddr = addr;
      pwrite = write;
      pwdata = write ? data : 32'h0;
      pstrb = write ? 4'hF : 4'h0;
      psel = 1'b1;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      waits   = 0;
      #1;
      while (pready !== 1'b1 && waits < 1000) begin
        if (pready !== 1'b0) fail("PREADY unknown");
        waits = waits + 1;
        @(negedge clk);
        #1;
      end
      if (waits >= 1000) fail("no PREADY");
      read_data  = prdata;
      read_error = pslverr;
      if (^prdata === 1'bx || pslverr === 1'bx) fail("unknown read data or PSLVERR");
      @(posedge clk);
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task write_reg(input [11:0] addr, input [31:0] data);
    begin
      apb(1'b1, addr, data);
      if (read_error !== 1'b0) begin
        $sformat(text, "write of %h to %h refused", data, addr);
        fail(text);
      end
    end
  endtask

  task read_reg(input [11:0] addr);
    begin
      apb(1'b0, addr, 32'h0);
      if (read_error !== 1'b0) begin
        $sformat(text, "read of %h refused", addr);
        fail(text);
      end
    end
  endtask
