// =============================================================================
// nas_sit_fn.vh : store index table partial tag of a word
// =============================================================================
//
// Included inside a module body after nas_params.vh.

// XOR fold of the word address above the table bucket's low bits. Words of
// one aligned 16 MiB region that share a table bucket never share a tag,
// because the lowest slice of the fold is kept whole and the bucket holds
// the bits below it.
function automatic [SIT_PTAG_W-1:0] sit_ptag;
  input [WORD_ADDR_W-1:0] word_addr;
  integer bit_pos;
  begin
    sit_ptag = {SIT_PTAG_W{1'b0}};
    for (bit_pos = SIT_PTAG_LSB; bit_pos < WORD_ADDR_W; bit_pos = bit_pos + 1) begin
      sit_ptag[(bit_pos-SIT_PTAG_LSB)%SIT_PTAG_W] = sit_ptag[(bit_pos-SIT_PTAG_LSB)%SIT_PTAG_W] ^
                                                    word_addr[bit_pos];
    end
  end
endfunction
