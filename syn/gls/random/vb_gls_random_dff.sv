`timescale 1ns / 1ps

// The start value is loaded by the first edge of start, at time 0. With a
// clocked always block in every flip-flop model instead of a table, Icarus
// spent over 13 minutes compiling the small build, against one minute with the
// tables of the platform's models.
primitive vb_gls_random_dff (q, clk, d, start);
  output q;
  reg q;
  input clk, d, start;

  table
    // clk  d  start : q : next
    (01)    0  ?     : ? : 0;
    (01)    1  ?     : ? : 1;
    (01)    x  ?     : ? : x;
    (?0)    ?  ?     : ? : -;
    (1x)    ?  ?     : ? : -;
    ?       *  ?     : ? : -;
    ?       ?  (?0)  : ? : 0;
    ?       ?  (?1)  : ? : 1;
  endtable
endprimitive
