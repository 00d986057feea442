package mnc_sched_pkg;
  import mnc_pkg::*;

  // ram geometry
  localparam int unsigned ValueWidth = 9;
  localparam int unsigned DegreeWidth = 5;
  localparam int unsigned WordAddrWidth = 9;
  localparam int unsigned EdgesPerWord = 2;
  localparam int unsigned EntriesPerWord = 4;
  localparam int unsigned TableWords = 16;
  localparam int unsigned TableRegion = 2 * TableWords;
  localparam int unsigned NumLayersWidth = LayerWidth + 1;

  typedef logic [WordAddrWidth-1:0] mnc_sched_addr_t;

  typedef struct packed {
    logic [NumLiftSets-1:0][ValueWidth-1:0] value;
    logic [ColWidth-1:0]                    col;
  } mnc_sched_ram_edge_t;

  typedef struct packed {
    logic [DegreeWidth-1:0] degree;
    mnc_sched_addr_t        addr;
    logic [ColWidth-1:0]    ext_col;
    logic [1:0]             deg_class;
    logic [LayerWidth-1:0]  row;
  } mnc_sched_entry_t;

  localparam int unsigned EdgeBits = $bits(mnc_sched_ram_edge_t);
  localparam int unsigned EntryBits = $bits(mnc_sched_entry_t);
  localparam int unsigned RamDataWidth = EdgesPerWord * EdgeBits;
  localparam int unsigned RamCheckWidth = secded_check_width(RamDataWidth);
  localparam int unsigned TablePad = RamDataWidth - EntriesPerWord * EntryBits;

  typedef logic [RamDataWidth-1:0] mnc_sched_data_t;

  // image words
  localparam logic [31:0] ImageMagic = 32'h5343_4E4D;
  localparam logic [15:0] ImageVersion = 16'd1;
  localparam int unsigned ImageValueWidth = 12;

  typedef struct packed {
    logic [15:0] rsvd;
    logic [15:0] bg2_edge_words;
    logic [15:0] bg1_edge_words;
    logic [7:0]  bg2_layers;
    logic [7:0]  bg1_layers;
    logic [15:0] total_words;
    logic [15:0] version;
    logic [31:0] magic;
  } mnc_sched_header_t;

  typedef struct packed {
    logic [79:0] rsvd;
    logic [15:0] first;
    logic [7:0]  ext_col;
    logic [7:0]  deg_class;
    logic [7:0]  degree;
    logic [7:0]  row;
  } mnc_sched_image_layer_t;

  typedef struct packed {
    logic [NumLiftSets-1:0][ImageValueWidth-1:0] value;
    logic [15:0]                                 rsvd;
    logic [7:0]                                  row;
    logic [7:0]                                  col;
  } mnc_sched_image_edge_t;

  // base graph geometry held while an image is loaded
  typedef struct packed {
    logic [1:0][NumLayersWidth-1:0]       num_layers;
    mnc_sched_addr_t                      edge_end;
  } mnc_sched_geom_t;

endpackage
