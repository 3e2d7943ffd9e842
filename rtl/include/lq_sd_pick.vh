// ============================================================================
// lq_sd_pick.vh : one-hot pick of the least of four values
// ============================================================================
// The includer sets STATES to 4 and PICK_W to the width of one value.

// Lowest index on ties
function [STATES-1:0] pick_lowest;
  input [STATES*PICK_W-1:0] values;
  reg [PICK_W-1:0] value0;
  reg [PICK_W-1:0] value1;
  reg [PICK_W-1:0] value2;
  reg [PICK_W-1:0] value3;
  reg le01, le02, le03, le12, le13, le23;
  begin
    value0         = values[0*PICK_W+:PICK_W];
    value1         = values[1*PICK_W+:PICK_W];
    value2         = values[2*PICK_W+:PICK_W];
    value3         = values[3*PICK_W+:PICK_W];
    le01           = value0 <= value1;
    le02           = value0 <= value2;
    le03           = value0 <= value3;
    le12           = value1 <= value2;
    le13           = value1 <= value3;
    le23           = value2 <= value3;
    pick_lowest[0] = le01 & le02 & le03;
    pick_lowest[1] = !le01 & le12 & le13;
    pick_lowest[2] = !le02 & !le12 & le23;
    pick_lowest[3] = !le03 & !le13 & !le23;
  end
endfunction
