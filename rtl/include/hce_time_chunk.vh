// ============================================================================
// hce_time_chunk.vh  Sample times split into 16-bit chunks
// ============================================================================

// Included at module scope after the TIME_WIDTH parameter. It has no include
// guard because every module that includes it needs its own copy.

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
// A chunked time holds each chunk with its carry or borrow on top
localparam HCE_CHUNK         = 16;
localparam HCE_CHUNKS        = TIME_WIDTH / HCE_CHUNK;
localparam HCE_CHUNKED_WIDTH = HCE_CHUNKS * (HCE_CHUNK + 1);

// ----------------------------------------------------------------------------
// Differences and compares
// ----------------------------------------------------------------------------
// Chunk differences of X - Y
function [HCE_CHUNKED_WIDTH-1:0] chunk_diff;
  input [TIME_WIDTH-1:0] x;
  input [TIME_WIDTH-1:0] y;
  integer chunk;
  begin
    chunk_diff = {HCE_CHUNKED_WIDTH{1'b0}};
    for (chunk = 0; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      chunk_diff[chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1] =
          {1'b0, x[chunk*HCE_CHUNK+:HCE_CHUNK]} - {1'b0, y[chunk*HCE_CHUNK+:HCE_CHUNK]};
    end
  end
endfunction

// X - Y is at least the bound, below 2^HCE_CHUNK. The borrows are carried
// across the chunks by zero and one detects instead of a carry chain.
function at_least;
  input [HCE_CHUNKED_WIDTH-1:0] diff;
  input [HCE_CHUNK-1:0] bound;
  reg borrow;
  reg upper_zero;
  reg chunk_zero;
  reg chunk_one;
  integer chunk;
  begin
    borrow     = diff[HCE_CHUNK];
    upper_zero = 1'b1;
    for (chunk = 1; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      chunk_zero = (diff[chunk*(HCE_CHUNK+1)+:HCE_CHUNK] == {HCE_CHUNK{1'b0}});
      chunk_one  = (diff[chunk*(HCE_CHUNK+1)+:HCE_CHUNK] == {{(HCE_CHUNK - 1) {1'b0}}, 1'b1});
      upper_zero = upper_zero & (borrow ? chunk_one : chunk_zero);
      borrow     = diff[chunk*(HCE_CHUNK+1)+HCE_CHUNK] | (chunk_zero & borrow);
    end
    at_least = ~borrow & (~upper_zero | (diff[HCE_CHUNK-1:0] >= bound));
  end
endfunction

// ----------------------------------------------------------------------------
// Sums
// ----------------------------------------------------------------------------
// Chunk sums of X + Y
function [HCE_CHUNKED_WIDTH-1:0] chunk_sum;
  input [TIME_WIDTH-1:0] x;
  input [TIME_WIDTH-1:0] y;
  integer chunk;
  begin
    chunk_sum = {HCE_CHUNKED_WIDTH{1'b0}};
    for (chunk = 0; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      chunk_sum[chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1] =
          {1'b0, x[chunk*HCE_CHUNK+:HCE_CHUNK]} + {1'b0, y[chunk*HCE_CHUNK+:HCE_CHUNK]};
    end
  end
endfunction

// Full sum from chunk sums. Each chunk takes the carry into it from the
// carries and all-ones detects below, so no carry ripples past one chunk.
function [TIME_WIDTH-1:0] chunk_join;
  input [HCE_CHUNKED_WIDTH-1:0] sum;
  reg carry;
  integer chunk;
  begin
    chunk_join = {TIME_WIDTH{1'b0}};
    carry      = 1'b0;
    for (chunk = 0; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      chunk_join[chunk*HCE_CHUNK+:HCE_CHUNK] =
          sum[chunk*(HCE_CHUNK+1)+:HCE_CHUNK] + {{(HCE_CHUNK - 1) {1'b0}}, carry};
      carry = sum[chunk*(HCE_CHUNK+1)+HCE_CHUNK] | (&sum[chunk*(HCE_CHUNK+1)+:HCE_CHUNK] & carry);
    end
  end
endfunction
