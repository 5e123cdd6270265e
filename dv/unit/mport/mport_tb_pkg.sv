/* verilator coverage_off */
package mport_tb_pkg;

  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;

  typedef logic [39:0] addr_t;
  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;

  // address map, every region is 1 MiB
  localparam addr_t ReadBase = 40'h01_0000_0000;
  localparam addr_t WriteBase = 40'h02_0000_0000;
  localparam addr_t RegionBytes = 40'h00_0010_0000;

  // pages of a region that answer with errors
  localparam logic [7:0] PageSlvErr = 8'hE0;
  localparam logic [7:0] PageDecErr = 8'hE1;
  localparam logic [7:0] PageMidSlvErr = 8'hE2;
  localparam logic [7:0] PageMidDecErr = 8'hE3;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  // response of the beat at addr: whole pages fail, or one beat in every 8 or 16
  function automatic logic [1:0] resp_of(addr_t addr);
    case (addr[19:12])
      PageSlvErr: return SlvErr;
      PageDecErr: return DecErr;
      PageMidSlvErr: return (addr[7:5] == 3'd3) ? SlvErr : Okay;
      PageMidDecErr: return (addr[8:5] == 4'd9) ? DecErr : Okay;
      default: return Okay;
    endcase
  endfunction

  // contents of memory that was never written
  function automatic beat_t pattern(addr_t addr);
    beat_t value;
    logic [31:0] hash;
    hash = 32'(addr >> 5) ^ {24'h5bd1e9, addr[39:32]};
    for (int unsigned word = 0; word < BeatBits / 32; word++) begin
      hash = hash * 32'h9e37_79b1 + 32'h7f4a_7c15 + word;
      hash = hash ^ (hash >> 15);
      value[32*word+:32] = hash;
    end
    return value;
  endfunction

  function automatic beat_t merge(beat_t old, beat_t data, strb_t strb);
    beat_t value;
    value = old;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      if (strb[b]) begin
        value[8*b+:8] = data[8*b+:8];
      end
    end
    return value;
  endfunction

  function automatic int unsigned popcount(strb_t strb);
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      count += int'(strb[b]);
    end
    return count;
  endfunction

endpackage
/* verilator coverage_on */
