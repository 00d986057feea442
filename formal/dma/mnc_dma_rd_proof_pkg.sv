package mnc_dma_rd_proof_pkg;

  import mnc_pkg::*;

  // Every stream of the proof lies in a 256-byte window, and bits 11 to 8 of its address hold
  // its client and stream number. Those bits are mixed into each byte, so a byte from another
  // stream at the same place in its window never matches.
  localparam int unsigned StreamTagWidth = 4;
  localparam int unsigned WindowAddrWidth = StreamTagWidth + 8;
  localparam int unsigned OpenStreams = 4;

  function automatic logic [7:0] memory_byte(logic [WindowAddrWidth-1:0] addr);
    return addr[7:0] ^ {addr[11:8], addr[11:8]};
  endfunction

  function automatic logic [AxiDataWidth-1:0] memory_beat(logic [WindowAddrWidth-5:0] beat_addr);
    logic [AxiDataWidth-1:0] data;
    for (int unsigned lane = 0; lane < AxiDataWidth / 8; lane++) begin
      data[lane*8+:8] = memory_byte({beat_addr, 4'(lane)});
    end
    return data;
  endfunction

endpackage
