// Flop primitive of the unreset ASAP7 flops with a known initial state, for the netlist case
`define _udp_def_altos_dff_

// The cell models take this primitive for DFFHQx4 and the other flops without reset, and
// leave the flops with reset on their own primitives. Starting the unreset flops at 0 keeps
// a datapath register or RAM read register that was never written from spreading X through
// logic whose result does not depend on it, while every flop with a reset still starts at X.
primitive altos_dff (q, v, clk, d, xcr);
  output q;
  reg q;
  input v, clk, d, xcr;

  initial q = 1'b0;

  table
    // v clk  d  xcr : q : q+
       ?  (01) 0  ?  : ? : 0;
       ?  (01) 1  ?  : ? : 1;
       ?  (01) x  ?  : ? : x;
       ?  (0x) ?  ?  : ? : x;
       ?  (x1) ?  ?  : ? : x;
       ?  (?0) ?  ?  : ? : -;
       ?  (1x) ?  ?  : ? : -;
       ?  ?    *  ?  : ? : -;
       *  ?    ?  ?  : ? : -;
       ?  ?    ?  *  : ? : -;
  endtable
endprimitive
