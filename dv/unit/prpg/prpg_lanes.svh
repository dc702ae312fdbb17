// PRPG step and phase shifter lanes

// State bits A, B and C of each lane, lane 0 first, typed from the phase
// shifter table of the interface specification
localparam int unsigned PRPG_LANE_BITS[32][3] = '{
  '{62, 14, 9},
  '{51, 43, 26},
  '{48, 4, 1},
  '{49, 43, 2},
  '{60, 10, 2},
  '{58, 20, 17},
  '{50, 20, 9},
  '{57, 37, 30},
  '{48, 46, 33},
  '{63, 32, 29},
  '{15, 14, 11},
  '{57, 29, 7},
  '{23, 18, 5},
  '{49, 46, 1},
  '{44, 35, 32},
  '{62, 55, 49},
  '{25, 18, 0},
  '{56, 45, 40},
  '{57, 44, 36},
  '{54, 47, 16},
  '{63, 43, 23},
  '{63, 62, 1},
  '{55, 24, 19},
  '{59, 58, 33},
  '{30, 27, 13},
  '{54, 22, 17},
  '{57, 50, 23},
  '{55, 33, 17},
  '{49, 35, 27},
  '{45, 41, 29},
  '{44, 39, 34},
  '{53, 40, 13}
};

// State after one step
function automatic bit [63:0] prpg_next(bit [63:0] value, bit [63:0] taps);
  return (value << 1) ^ (value[63] ? taps : 64'd0);
endfunction

// All 32 lanes of a state
function automatic bit [31:0] prpg_lanes(bit [63:0] value);
  bit [31:0] lanes;
  for (int lane = 0; lane < 32; lane++) begin
    lanes[lane] = value[PRPG_LANE_BITS[lane][0]] ^ value[PRPG_LANE_BITS[lane][1]]
                ^ value[PRPG_LANE_BITS[lane][2]];
  end
  return lanes;
endfunction

// Stimulus of a period on a port of the given width: lane 0 alone when
// serial, lanes at or above the width low
function automatic bit [31:0] prpg_stimulus(bit [63:0] value, bit parallel, int width);
  bit [31:0] lanes;
  lanes = prpg_lanes(value);
  if (!parallel) return {31'd0, lanes[0]};
  for (int lane = width; lane < 32; lane++) lanes[lane] = 1'b0;
  return lanes;
endfunction
