// Codeword layout and GF(2^8) helpers of the RS(10,8) data path
package sf_ecc_pkg;

  import sf_pkg::*;

  localparam int unsigned DataSymbols = 8;
  localparam int unsigned CwDataWidth = DataSymbols * SymbolWidth;
  localparam int unsigned CwWidth = NumDevices * SymbolWidth;
  localparam int unsigned DevIdxWidth = 4;
  localparam int unsigned SymbolLanes = 4;
  localparam int unsigned MaxDiffSymbols = 3;

  localparam logic [DevIdxWidth-1:0] NoDevice = 4'hf;

  typedef logic [NumDevices-1:0][SymbolWidth-1:0] codeword_t;
  typedef logic [DataSymbols-1:0][SymbolWidth-1:0] cw_data_t;
  typedef codeword_t [NumCodewords-1:0] burst_cw_t;
  typedef cw_data_t [NumCodewords-1:0] burst_data_t;
  typedef logic [ChanDataWidth-1:0] chan_data_t;

  // Decoder summary of each channel of one stripe
  typedef struct packed {
    read_src_e                              source;
    dram_addr_t                             addr;
    logic [NumChannels-1:0]                 killed;
    logic [NumChannels-1:0]                 missing;
    logic [NumChannels-1:0]                 suspect;
    logic [NumChannels-1:0]                 has_corr;
    logic [NumChannels-1:0]                 both_marks;
    logic [NumChannels-1:0][NumDevices-1:0] marked;
    logic [NumChannels-1:0][NumDevices-1:0] corr_devs;
  } raim_status_t;

  // Cross-check result of one stripe, turned into its decode event a stage later
  typedef struct packed {
    read_src_e                               source;
    dram_addr_t                              addr;
    logic [NumChannels-1:0]                  killed;
    logic [NumChannels-1:0]                  missing;
    logic [NumChannels-1:0]                  erased;
    logic [NumChannels-1:0]                  rebuild;
    logic [NumChannels-1:0]                  has_corr;
    logic [NumChannels-1:0]                  candidate;
    logic [NumChannels-1:0]                  suspect;
    logic [NumChannels-1:0]                  one_diff;
    logic [NumChannels-1:0]                  multi_dev;
    logic [NumChannels-1:0][DevIdxWidth-1:0] diff_dev;
    logic [NumChannels-1:0][DevIdxWidth-1:0] corr_dev;
    logic                                    mismatch;
    logic                                    blame;
    logic                                    ue;
  } raim_flags_t;

  typedef enum logic [1:0] {
    DEC_LOCATE    = 2'd0,
    DEC_ONE_MARK  = 2'd1,
    DEC_TWO_MARKS = 2'd2
  } dec_mode_e;

  // Symbol bit j of device d in codeword w drives pin bit p = (j + w) mod 8, which sits on
  // beat 2w + p/4, lane 4d + p%4. The rotation turns a fixed pin pattern into a different
  // symbol error in each codeword.
  function automatic int unsigned burst_bit(input int unsigned w, input int unsigned d,
                                            input int unsigned j);
    int unsigned pin;
    pin = (j + w) % SymbolWidth;
    return BeatWidth * (2 * w + pin / SymbolLanes) + SymbolLanes * d + pin % SymbolLanes;
  endfunction

  function automatic burst_cw_t burst_to_cw(input logic [BurstWidth-1:0] burst);
    burst_cw_t cw;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      for (int unsigned d = 0; d < NumDevices; d++) begin
        for (int unsigned j = 0; j < SymbolWidth; j++) begin
          cw[w][d][j] = burst[burst_bit(w, d, j)];
        end
      end
    end
    return cw;
  endfunction

  function automatic logic [BurstWidth-1:0] cw_to_burst(input burst_cw_t cw);
    logic [BurstWidth-1:0] burst;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      for (int unsigned d = 0; d < NumDevices; d++) begin
        for (int unsigned j = 0; j < SymbolWidth; j++) begin
          burst[burst_bit(w, d, j)] = cw[w][d][j];
        end
      end
    end
    return burst;
  endfunction

  // Data symbols of a burst in line order: byte 8w + d is symbol d of codeword w
  function automatic chan_data_t burst_data(input logic [BurstWidth-1:0] burst);
    burst_cw_t   cw;
    burst_data_t data;
    cw = burst_to_cw(burst);
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      data[w] = cw[w][DataSymbols-1:0];
    end
    return chan_data_t'(data);
  endfunction

  // Product with a constant given as bit rows
  function automatic logic [SymbolWidth-1:0] mat_mul(input logic [7:0][SymbolWidth-1:0] rows,
                                                     input logic [SymbolWidth-1:0] x);
    logic [SymbolWidth-1:0] y;
    for (int unsigned i = 0; i < SymbolWidth; i++) begin
      y[i] = ^(rows[i] & x);
    end
    return y;
  endfunction

  function automatic logic [DevIdxWidth-1:0] dev_index(input logic [NumDevices-1:0] onehot);
    logic [DevIdxWidth-1:0] index;
    index = '0;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      if (onehot[d]) index |= DevIdxWidth'(d);
    end
    return index;
  endfunction

  function automatic logic [NumDevices-1:0] dev_onehot(input logic [DevIdxWidth-1:0] index);
    logic [NumDevices-1:0] onehot;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      onehot[d] = (index == DevIdxWidth'(d));
    end
    return onehot;
  endfunction

  function automatic logic several(input logic [NumDevices-1:0] mask);
    return (mask & (mask - 1'b1)) != '0;
  endfunction

  // Devices a decoder used as erasures
  function automatic logic [NumDevices-1:0] marked_devices(input mark_t [1:0] marks);
    logic [NumDevices-1:0] mask;
    mask = '0;
    for (int unsigned m = 0; m < 2; m++) begin
      if (marks[m].valid) mask |= dev_onehot(marks[m].dev);
    end
    return mask;
  endfunction

endpackage
