// channel slot of one block, ch[c][j] in the decoder's column and lane order
class mnc_model_slot;

  int unsigned zc;
  byte         ch  [NumColsMax][ModelZMax];
  byte         circ[        ];

  function new(int unsigned lifting = 2);
    zc = lifting;
    clear();
  endfunction

  function void clear();
    foreach (ch[c, j]) ch[c][j] = 0;
    circ.delete();
  endfunction

  function int value(int unsigned c, int unsigned j);
    if (c < 2) return 0;
    return int'(ch[c][j]);
  endfunction

  function bit col_active(int unsigned c);
    if (c < 2) return 1'b0;
    for (int unsigned j = 0; j < zc; j++) begin
      if (ch[c][j] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void activity(output bit active[NumColsMax]);
    for (int unsigned c = 0; c < NumColsMax; c++) active[c] = col_active(c);
  endfunction

endclass
