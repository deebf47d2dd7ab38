// ============================================================================
// hce_time_chunk.vh  Sample times split into 16-bit chunks
// ============================================================================

// Included at module scope after the TIME_WIDTH parameter. It has no include
// guard because every module that includes it needs its own copy.

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
// A chunked time holds each chunk with its carry or borrow on top, and a
// chunked sum holds two of them
localparam HCE_CHUNK            = 16;
localparam HCE_CHUNKS           = TIME_WIDTH / HCE_CHUNK;
localparam HCE_CHUNKED_WIDTH    = HCE_CHUNKS * (HCE_CHUNK + 1);
localparam HCE_CHUNK_SUMS_WIDTH = 2 * HCE_CHUNKED_WIDTH;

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
// Chunk sums of X + Y for a carry in of zero, in the low half, and of one, in
// the high half
function [HCE_CHUNK_SUMS_WIDTH-1:0] chunk_sum;
  input [TIME_WIDTH-1:0] x;
  input [TIME_WIDTH-1:0] y;
  reg [HCE_CHUNK:0] x_chunk;
  reg [HCE_CHUNK:0] y_chunk;
  integer chunk;
  begin
    chunk_sum = {HCE_CHUNK_SUMS_WIDTH{1'b0}};
    for (chunk = 0; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      x_chunk = {1'b0, x[chunk*HCE_CHUNK+:HCE_CHUNK]};
      y_chunk = {1'b0, y[chunk*HCE_CHUNK+:HCE_CHUNK]};
      chunk_sum[chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1] = x_chunk + y_chunk;
      chunk_sum[HCE_CHUNKED_WIDTH+chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1] =
          x_chunk + y_chunk + {{HCE_CHUNK{1'b0}}, 1'b1};
    end
  end
endfunction

// Full sum from the chunk sums. Each chunk selects its sum by the carry into
// it, and the carries pass from chunk to chunk through selects only.
function [TIME_WIDTH-1:0] chunk_join;
  input [HCE_CHUNK_SUMS_WIDTH-1:0] sums;
  reg [HCE_CHUNK:0] chunk_result;
  reg carry;
  integer chunk;
  begin
    chunk_join = {TIME_WIDTH{1'b0}};
    carry      = 1'b0;
    for (chunk = 0; chunk < HCE_CHUNKS; chunk = chunk + 1) begin
      chunk_result = carry ? sums[HCE_CHUNKED_WIDTH+chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1] :
          sums[chunk*(HCE_CHUNK+1)+:HCE_CHUNK+1];
      chunk_join[chunk*HCE_CHUNK+:HCE_CHUNK] = chunk_result[HCE_CHUNK-1:0];
      carry = chunk_result[HCE_CHUNK];
    end
  end
endfunction
