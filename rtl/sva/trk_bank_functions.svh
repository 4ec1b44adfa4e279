// Entry bank of a tracker index, and the banks that a vector of entries touches.
// The including checker defines N, IDX_W, BANKS and BANK_N.

function [BANKS-1:0] bank_of;
  input valid;
  input [IDX_W-1:0] index;
  begin
    bank_of = {BANKS{1'b0}};
    bank_of[index[IDX_W-1-:`GLC_TRK_BANK_W]] = valid;
  end
endfunction

function [BANKS-1:0] banks_in;
  input [N-1:0] vector;
  integer bank;
  begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      banks_in[bank] = |vector[bank*BANK_N+:BANK_N];
    end
  end
endfunction
