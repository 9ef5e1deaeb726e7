// ============================================================================
// brn_secded.vh : SECDED code geometry functions
// ============================================================================

// Included inside a module body that declares DATA_W. There is no include guard,
// because every module that includes the file needs its own copy of the functions.
// Lint takes the decoder's copy inside a wrapper for a hidden declaration of the
// wrapper's copy, so VARHIDDEN is waived for these functions only.

/* verilator lint_off VARHIDDEN */

function integer check_bits;
  input integer width;
  integer bits;
  begin
    bits = 1;
    while ((1 << bits) < width + bits + 1) bits = bits + 1;
    check_bits = bits;
  end
endfunction

// Hamming position of data bit `index`, skipping the powers of two
function integer data_position;
  input integer index;
  integer position;
  integer count;
  begin
    count         = 0;
    data_position = 0;
    for (position = 3; count <= index; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        if (count == index) data_position = position;
        count = count + 1;
      end
    end
  end
endfunction

function [DATA_W-1:0] check_mask;
  input integer bit_index;
  integer index;
  begin
    for (index = 0; index < DATA_W; index = index + 1)
    check_mask[index] = ((data_position(index) >> bit_index) & 1) != 0;
  end
endfunction

/* verilator lint_on VARHIDDEN */
