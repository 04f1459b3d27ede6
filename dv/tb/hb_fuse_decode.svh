// =============================================================================
// hb_fuse_decode.svh : fuse block decoder and encoder for checking
// =============================================================================

int decode_position;
int decode_end;

function bit next_fuse_bit();
  bit value = decode_position < decode_end ? fuse.fuse[decode_position] : 1'b0;
  decode_position++;
  return value;
endfunction

function int next_fuse_field(int bits);
  int value = 0;
  for (int k = 0; k < bits; k++) value = (value << 1) | next_fuse_bit();
  return value;
endfunction

function bit header_valid(bit [31:0] header);
  int zeros  = 0;
  int offset = header[11:0];
  int length = header[23:12];
  for (int k = 0; k < 24; k++) zeros += !header[k];
  return header[28:24] == 5'(zeros) && header[30:29] == 2'b00 &&
         offset >= 32 * build.fuse_blocks && offset + length <= build.fuse_bits;
endfunction

// Decodes every committed block into a chain image, ORed as the reload does.
function void decode_fuses(output bit image[16][], output int headers, output int blocks);
  headers = 0;
  blocks  = 0;
  for (int m = 0; m < build.memories; m++) image[m] = new[build.segment_bits(m)];

  for (int k = 0; k < build.fuse_blocks; k++) begin
    bit [31:0] header = fuse.word(k);
    int        m;
    if (header == 0) continue;
    headers++;
    if (!header_valid(header) || !header[31]) continue;
    blocks++;
    decode_position = header[11:0];
    decode_end      = header[11:0] + header[23:12];

    m = build.memories - 1;
    while (m >= 0) begin
      if (build.entries(m) == 0) begin
        m--;
        continue;
      end
      if (!next_fuse_bit()) begin
        int run = next_fuse_field(build.mem_bits) + 1;
        while (run > 0 && m >= 0) begin
          if (build.entries(m) > 0) run--;
          m--;
        end
      end else begin
        for (int e = 0; e < build.entries(m); e++) begin
          int offset = entry_enable_offset(m, e);
          int bits = e < build.sr_m[m] ? build.row_bits : build.col_bits;
          if (next_fuse_bit()) begin
            int line = next_fuse_field(bits);
            image[m][offset] = 1'b1;
            for (int b = 0; b < bits; b++) image[m][offset+1+b] |= line[bits-1-b];
          end
        end
        m--;
      end
    end
    void'(sb.check(decode_position <= decode_end,
                   $sformatf("block %0d decoding ran %0d bits past its length", k,
                             decode_position - decode_end)));
    while (decode_position < decode_end)
      void'(sb.check(!next_fuse_bit(), $sformatf("block %0d padding bit %0d is zero", k,
                                                  decode_position - 1)));
  end
endfunction

// ----------------------------------------------------------------- encoding
// Block of every enabled entry in image, runs merged up to 2^MEM_BITS.
function void encode_block(bit image[16][], output bit bits[$]);
  int m = build.memories - 1;
  bits.delete();
  while (m >= 0) begin
    bit adds = 0;
    if (build.entries(m) == 0) begin
      m--;
      continue;
    end
    for (int e = 0; e < build.entries(m); e++) adds |= image[m][entry_enable_offset(m, e)];
    if (!adds) begin
      int run = 0;
      while (m >= 0 && run < (1 << build.mem_bits)) begin
        bit empty = 1;
        if (build.entries(m) > 0) begin
          for (int e = 0; e < build.entries(m); e++)
            if (image[m][entry_enable_offset(m, e)]) empty = 0;
          if (!empty) break;
          run++;
        end
        m--;
      end
      bits.push_back(1'b0);
      for (int b = build.mem_bits - 1; b >= 0; b--) bits.push_back(1'((run - 1) >> b));
    end else begin
      bits.push_back(1'b1);
      for (int e = 0; e < build.entries(m); e++) begin
        int offset = entry_enable_offset(m, e);
        int width = e < build.sr_m[m] ? build.row_bits : build.col_bits;
        bits.push_back(image[m][offset]);
        if (image[m][offset]) for (int b = 0; b < width; b++) bits.push_back(image[m][offset+1+b]);
      end
      m--;
    end
  end
endfunction

function bit [31:0] make_header(int offset, int length, bit commit);
  bit [31:0] header = '0;
  int        zeros = 0;
  header[11:0]  = 12'(offset);
  header[23:12] = 12'(length);
  for (int k = 0; k < 24; k++) zeros += !header[k];
  header[28:24] = 5'(zeros);
  header[31]    = commit;
  return header;
endfunction

// Writes a block at offset under header k and returns the first bit after it.
function int preload_block(int k, int offset, bit image[16][], bit commit);
  bit bits[$];
  encode_block(image, bits);
  fuse.preload_word(k, make_header(offset, bits.size(), commit));
  foreach (bits[b]) fuse.preload_bit(offset + b, bits[b]);
  return offset + bits.size();
endfunction
