// Compressor internal sizes and types
package mtc_comp_pkg;
  import mtc_pkg::*;

  // Page geometry
  localparam int unsigned WordBytes = 8;
  localparam int unsigned PageWords = PageBytes / WordBytes;
  localparam int unsigned WordW = $clog2(PageWords);
  localparam int unsigned WordCountW = WordW + 1;
  localparam int unsigned WordDataW = WordBytes * 8;
  localparam int unsigned PairW = 2 * WordDataW;
  localparam int unsigned WideWords = 3;
  localparam int unsigned WideW = WideWords * WordDataW;
  localparam int unsigned SpanBytes = 2 * WordBytes;
  localparam int unsigned SpanW = SpanBytes * 8;
  localparam int unsigned PosW = $clog2(PageBytes);
  localparam int unsigned PosCountW = PosW + 1;

  // LZ4 block rules. No match starts in the last 12 bytes and the last 5 are literals.
  localparam int unsigned MinMatch = 4;
  localparam int unsigned LastMatchStart = PageBytes - 12;
  localparam int unsigned MatchEndLimit = PageBytes - 5;

  // Hash table. A smaller table keeps the banks and takes the low index bits of the hash.
  localparam int unsigned HashBanks = 16;
  localparam int unsigned HashEntries = 4096;
  localparam int unsigned BankW = $clog2(HashBanks);
  localparam int unsigned HashW = $clog2(HashEntries);
  localparam int unsigned EpochW = 8;
  localparam int unsigned KeyW = 32;

  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic [PosW-1:0]   position;
    logic [KeyW-1:0]   key;
  } hash_entry_t;

  // Scan results of one word, kept in the window
  localparam int unsigned WindowSlots = 32;
  localparam int unsigned SlotW = $clog2(WindowSlots);

  // Rate limits of the match finder. It takes no new match while it trails the scan by
  // LagLimit words or more, or while the encoder holds BacklogLimit queued sequences, so
  // the window never fills and the scan never waits. ScanDepth words are in flight from
  // issue to slot write, and the lag can pass its limit by LagOvershoot before the
  // registered limit takes effect.
  localparam int unsigned ScanDepth = 3;
  localparam int unsigned LagLimit = 26;
  localparam int unsigned LagOvershoot = 2;
  localparam int unsigned ScheduleW = WordCountW + 1;
  localparam int unsigned SeqQueueDepth = 16;
  localparam int unsigned SeqCountW = $clog2(SeqQueueDepth + 1);
  localparam int unsigned BacklogLimit = 8;

  typedef struct packed {
    logic [WordBytes-1:0]           hit;
    logic [WordBytes-1:0][PosW-1:0] after_key;
    logic [PairW-1:0]               data;
  } window_slot_t;

  // One LZ4 sequence as positions in the page. The last one has literals only
  // and its start is the page end. A long match is sent in two parts, the head
  // (token, literals and offset) and then the tail (match length bytes).
  typedef struct packed {
    logic                 last;
    logic                 head;
    logic                 tail;
    logic [PosW-1:0]      anchor;
    logic [PosCountW-1:0] start;
    logic [PosW-1:0]      source;
    logic [PosW-1:0]      finish;
  } sequence_t;

  // Encoder descriptor of one sequence
  localparam int unsigned ExtW = 5;
  localparam int unsigned TotalW = PosCountW;

  typedef struct packed {
    logic              last;
    logic [7:0]        token;
    logic [ExtW-1:0]   lit_ext;
    logic [7:0]        lit_rest;
    logic [ExtW-1:0]   match_ext;
    logic [7:0]        match_rest;
    logic [PosW-1:0]   offset;
    logic [ExtW-1:0]   head;
    logic [TotalW-1:0] head_lit;
    logic [TotalW-1:0] tail_base;
  } seq_fields_t;

  // Up to sixteen stream bytes, byte 0 first
  localparam int unsigned ChunkCountW = $clog2(SpanBytes + 1);

  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [ChunkCountW-1:0] count;
    logic [SpanW-1:0]       data;
  } chunk_t;

  // Output buffer
  localparam int unsigned OutWordBytes = FarBeatBytes;
  localparam int unsigned OutWords = StreamMaxBytes / OutWordBytes;
  localparam int unsigned OutWordW = $clog2(OutWords);
  localparam int unsigned OutFillW = $clog2(OutWordBytes);
  localparam int unsigned OutW = OutWordBytes * 8;

  typedef struct packed {
    logic [StreamBeatW-1:0] beat;
    logic [OutW-1:0]        data;
    logic                   last;
  } beat_entry_t;

  // Twenty-four bytes to the sixteen starting at a byte offset
  function automatic logic [SpanW-1:0] wide_bytes(input logic [WideW-1:0] data,
                                                  input logic [2:0] offset);
    return SpanW'(data >> {offset, 3'd0});
  endfunction

  // CRC-32 as XOR masks. Column j of a mask set is the register after the given number of
  // bytes starting from unit vector j, so each output bit is the parity of the masked
  // input and synthesizes as a balanced XOR tree.
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;

  typedef logic [31:0][31:0] crc_state_mask_t;
  typedef logic [31:0][SpanW-1:0] crc_data_mask_t;

  function automatic crc_state_mask_t crc_state_masks(input int unsigned bytes);
    logic            [31:0] crc;
    crc_state_mask_t        masks;
    masks = '0;
    for (int unsigned column = 0; column < 32; column++) begin
      crc = 32'd1 << column;
      for (int unsigned step = 0; step < 8 * bytes; step++) begin
        crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
      end
      for (int unsigned row = 0; row < 32; row++) masks[row][column] = crc[row];
    end
    return masks;
  endfunction

  function automatic crc_data_mask_t crc_data_masks();
    logic           [31:0] crc;
    crc_data_mask_t        masks;
    masks = '0;
    for (int unsigned column = 0; column < SpanW; column++) begin
      crc = 32'd1 << (column % 8);
      for (int unsigned step = 0; step < SpanW - 8 * (column / 8); step++) begin
        crc = crc[0] ? ((crc >> 1) ^ CrcPoly) : (crc >> 1);
      end
      for (int unsigned row = 0; row < 32; row++) masks[row][column] = crc[row];
    end
    return masks;
  endfunction

  // Candidate hash of four key bytes, XOR only
  function automatic logic [HashW-1:0] key_hash(input logic [KeyW-1:0] key);
    logic [KeyW-1:0] mixed;
    mixed = key ^ (key >> 13) ^ (key >> 21);
    mixed = mixed ^ (mixed << 5);
    return HashW'(mixed ^ (mixed >> 12));
  endfunction
endpackage
