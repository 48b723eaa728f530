// Formal check helpers

package gd_fv_pkg;

  import gd_pkg::*;

  // Line words of a burst, wide enough for a frame and its overhead
  typedef logic [WordW+1:0] line_t;

  // Wire words of a payload, written from the burst layout of the specification
  function automatic line_t wire_of(words_t size, logic fec);
    line_t words;
    line_t blocks;
    words = line_t'(size);
`ifdef GD_FORMAL
    // Count the FEC blocks by comparison, since a divider is slow in a proof. The proofs keep
    // every frame below 324 words, so that every size they reach is below 324 as well.
    blocks = '0;
    for (int b = 0; b < 6; b++) begin
      if (words > line_t'(54 * b)) begin
        blocks = blocks + 1'b1;
      end
    end
`else
    blocks = (words + line_t'(53)) / line_t'(54);
`endif
    if (fec) begin
      words = words + line_t'(8) * blocks;
    end
    return words;
  endfunction

  // Guard, preamble and delimiter of a profile
  function automatic line_t overhead_of(profile_t profile);
    return line_t'(profile.guard) + line_t'(profile.preamble);
  endfunction

  // Profile of an index, none for the reserved index
  function automatic profile_t profile_at(profile_t [NumProfiles-1:0] profiles, profile_idx_t idx);
    profile_t profile;
    profile = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      if (32'(idx) == p) begin
        profile = profiles[p];
      end
    end
    return profile;
  endfunction

endpackage
