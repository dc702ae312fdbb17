// PRPG and phase shifter model

`include "prpg_lanes.svh"

class prpg_model;
  bit [63:0] taps;
  bit [63:0] state;
  int unsigned steps;

  function void clear();
    taps  = '0;
    state = '0;
    steps = 0;
  endfunction

  function void load(bit [63:0] new_taps, bit [63:0] seed);
    taps  = new_taps;
    state = seed;
  endfunction

  // Lanes of the period that starts now, then the step
  function bit [31:0] shift(bit parallel, int width);
    bit [31:0] stimulus;
    stimulus = prpg_stimulus(state, parallel, width);
    state    = prpg_next(state, taps);
    steps++;
    return stimulus;
  endfunction

  function new();
    clear();
  endfunction
endclass

