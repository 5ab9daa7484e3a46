// ============================================================================
// ofg_map_hash.vh
// Bucket hashes of the instrument key map
// ============================================================================

function [OFG_MAP_BUCKET_W-1:0] hash0;
  input [OFG_KEY_W-1:0] key;
  begin
    hash0 = key[9:0] ^ key[19:10] ^ key[29:20] ^ {8'b0, key[31:30]};
  end
endfunction

function [OFG_MAP_BUCKET_W-1:0] hash1;
  input [OFG_KEY_W-1:0] key;
  begin
    hash1 = key[14:5] ^ key[24:15] ^ {key[4:0], key[31:27]} ^ {8'b0, key[26:25]};
  end
endfunction
