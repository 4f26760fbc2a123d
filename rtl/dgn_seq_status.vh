// status word and state classes shared by the sequencer units, included inside the module

function [`DGN_DATA_W-1:0] status_word;
  input [`DGN_PERIOD_LOW_W-1:0] period;
  input [`DGN_STATE_W-1:0] channel_state;
  input [`DGN_GEN_W-1:0] channel_generation;
  input lock;
  input missed;
  input late;
  begin
    status_word = {period, 5'd0, late, missed, lock, channel_generation, 1'b0, channel_state};
  end
endfunction

function running_state;
  input [`DGN_STATE_W-1:0] channel_state;
  begin
    running_state = (channel_state == `DGN_STATE_PULLIN) ||
        (channel_state == `DGN_STATE_NH_SYNC) || (channel_state == `DGN_STATE_TRACK);
  end
endfunction
