// Word enable of the transmit conveyor

interface ul_txpace_if;
  // Phase of the modulo-5 counter; at 10 Gb/s words go out in phases 0 and 2
  logic [2:0] phase;
  logic       word_en;

  modport mac(output phase, output word_en);

  modport user(input phase, input word_en);
endinterface
