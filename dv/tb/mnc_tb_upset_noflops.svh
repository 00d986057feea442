// The codec build without its generated flop list (MNC_TB_NO_FLOP_TABLE), whose campaigns draw
// from RAM and triplicated places only. RamModels is the number of RAM model instances in the
// codec build's hierarchy, as the generated list counts them, and must follow every RAM the
// build adds.
localparam int unsigned FlopVariables = 0;
localparam int unsigned FlopBits = 0;
localparam int unsigned MaxFlopWidth = 1;
localparam int unsigned RamModels = 41;

function automatic void add_flop_places(ref flop_range_t ranges[$]);
  ranges.delete();
endfunction

task automatic flop_flip(input int unsigned index, input int unsigned bit_index,
                         output bit held, output bit known);
  held  = 1'b0;
  known = 1'b0;
  $fatal(1, "flop upset %0d bit %0d: this codec build has no flop list", index, bit_index);
endtask
