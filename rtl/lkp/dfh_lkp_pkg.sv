package dfh_lkp_pkg;

  import dfh_pkg::*;

  // table geometry
  localparam int LKP_WAYS = 2;
  localparam int LKP_BUCKETS = 512;
  localparam int LKP_BUCKET_W = 9;
  localparam int LKP_SLOTS = 2;
  localparam int LKP_STASH = 8;
  localparam int LKP_STASH_W = 3;

  // cuckoo path search
  localparam int LKP_VERTICES = 64;
  localparam int LKP_VERTEX_W = 6;
  localparam int LKP_MAX_DEPTH = 5;
  localparam int LKP_DEPTH_W = 3;

  typedef struct packed {
    logic       valid;
    lkp_key_t   key;
    lkp_value_t value;
  } lkp_entry_t;
  localparam int LKP_ENTRY_W = $bits(lkp_entry_t);
  localparam int LKP_ROW_W = LKP_SLOTS * LKP_ENTRY_W;

  // hash, two substitution rounds around a linear mix. A linear hash alone maps keys that
  // differ only in a group or port range onto too few buckets to hold the channel keys.
  localparam int LKP_MIX_IN_W = 84;
  localparam int LKP_MIX_W = 36;

  localparam logic [3:0] SBOX[16] = '{
      4'hc,
      4'h5,
      4'h6,
      4'hb,
      4'h9,
      4'h0,
      4'ha,
      4'hd,
      4'h3,
      4'he,
      4'hf,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  localparam logic [LKP_MIX_IN_W-1:0] MIX_MASK[LKP_WAYS][LKP_MIX_W] = '{
      '{
          84'h0e3e7e47119871cf9abe0,
          84'h0a0b762ce1ffad85b1c36,
          84'h6678e0cf91633be7328c1,
          84'h5ded01fd897255030916d,
          84'h70b0f36ca1465c9b326d9,
          84'h2d6d434e846ab6e48d679,
          84'h4f9956f44842fb582b526,
          84'h039ccbfc9e24f766f3abf,
          84'h6ab0af0362594a0f934dc,
          84'h471b5176ecbc97de6b416,
          84'h6bcfec19903639183de07,
          84'h1b87bc691944865ec05cb,
          84'h7cf00a34d7a3fd891309e,
          84'h1f57f6fb49b16a3664955,
          84'h67087b3f7d04fc7a99da6,
          84'h7671d2d24efd06f4c9e93,
          84'h3c36e0f64326e25e5af68,
          84'h4be36d7cbf034a6ab7aca,
          84'h7debffee0039301d5aec2,
          84'h3f51f687bfa61a575e535,
          84'h6e3bff7f520ac3ea0d1b8,
          84'h0fe1bfcd02b48890bc927,
          84'h5777584c52cd3acba40db,
          84'h4629a4f3dbf7307f93cdf,
          84'h6196670ab445a25f95cd4,
          84'h51b6de75eb9b4995d2a1b,
          84'h0768f6db4ff7bb92ec5a2,
          84'h3b0a9cc166f0d689aad88,
          84'h7fad3e091d4f1c676c1e6,
          84'h495e53e3217ed49ae358e,
          84'h3ca65867d41aee54264b1,
          84'h7ec38e607081cc1b20de0,
          84'h404e60924d46247d0856f,
          84'h19fa50dd051f08a0fe5da,
          84'h3cc91c44ebca6d3903f48,
          84'h5cd3659120ce9b2ff3b2c
      },
      '{
          84'h58e5a4e32e07812ea53c6,
          84'h1b6e10fbe57e12637edcc,
          84'h77117c43a3c188f6ffa35,
          84'h30881356370ae5cae9ed0,
          84'h077eda8401b995ffb4c42,
          84'h3ea5aa3ccce6d5d5b6b0e,
          84'h2de586cc20eb52a5f9de4,
          84'h6dbdf77b427cd815411a8,
          84'h1d38ba7f60afea778b2ec,
          84'h578896c8d4d7affacd038,
          84'h08798a6f361a92744c097,
          84'h48cd6deaada2c01e8704f,
          84'h0536f9d2a917faa5d2809,
          84'h0b019d48e2734d1237739,
          84'h5df9773f002622683f1e8,
          84'h18c0ba6e22741e815ddd3,
          84'h0e2a8b379908a24cff96d,
          84'h39ddf009a4457d570dd24,
          84'h29fc6c0602e9069454b79,
          84'h43faf79d2bce81bb3dc10,
          84'h1bfa821d1ce34d5d216d7,
          84'h2e73a393ddda4406ccc74,
          84'h188ec13908d934a3b20fd,
          84'h0c9fc2a4e064eda78376f,
          84'h6fcc156b177eef434b178,
          84'h3861a1125eef550989796,
          84'h48339aeca5cc8f234547f,
          84'h4c3175ae974d780502f51,
          84'h77b4fc93c8e2c6dfa1679,
          84'h15c15ee463becb82c7bed,
          84'h3785afcbab833f421382a,
          84'h630da5307f9957f6d2a3b,
          84'h01eaf4a8ff39ddf9bd552,
          84'h3f678b96b155d24b87f94,
          84'h26a6b2ccc62bbfe34047f,
          84'h093b70d0bf339709ccf50
      }
  };
  localparam logic [LKP_MIX_W-1:0] BUCKET_MASK[LKP_WAYS][LKP_BUCKET_W] = '{
      '{
          36'h1eaacb5fa,
          36'ha94b4e5f5,
          36'h031762b72,
          36'h73902a1e8,
          36'h340c073d6,
          36'h5b8b4e581,
          36'hf393a3f12,
          36'haa476b967,
          36'h8c3d434c5
      },
      '{
          36'hd227acaf7,
          36'h14821a6e7,
          36'h4c5cb4792,
          36'h4d7348b29,
          36'hc0854b1af,
          36'h26afe5b2a,
          36'h65283abf1,
          36'h8c3a47587,
          36'h0d39fbad5
      }
  };

  function automatic logic [LKP_MIX_IN_W-1:0] lkp_substitute_key(input lkp_key_t key);
    logic [LKP_MIX_IN_W-1:0] padded;
    logic [LKP_MIX_IN_W-1:0] result;
    padded = LKP_MIX_IN_W'(key);
    for (int nibble = 0; nibble < LKP_MIX_IN_W / 4; nibble++) begin
      result[4*nibble+:4] = SBOX[padded[4*nibble+:4]];
    end
    return result;
  endfunction

  // first round, key to mix word
  function automatic logic [LKP_MIX_W-1:0] lkp_mix(input logic way, input lkp_key_t key);
    logic [LKP_MIX_IN_W-1:0] substituted;
    logic [LKP_MIX_W-1:0] result;
    substituted = lkp_substitute_key(key);
    for (int bit_index = 0; bit_index < LKP_MIX_W; bit_index++) begin
      result[bit_index] = ^(substituted & MIX_MASK[way][bit_index]);
    end
    return result;
  endfunction

  // second round, mix word to bucket
  function automatic logic [LKP_BUCKET_W-1:0] lkp_bucket(input logic way,
                                                         input logic [LKP_MIX_W-1:0] mix);
    logic [LKP_MIX_W-1:0] substituted;
    logic [LKP_BUCKET_W-1:0] result;
    for (int nibble = 0; nibble < LKP_MIX_W / 4; nibble++) begin
      substituted[4*nibble+:4] = SBOX[mix[4*nibble+:4]];
    end
    for (int bit_index = 0; bit_index < LKP_BUCKET_W; bit_index++) begin
      result[bit_index] = ^(substituted & BUCKET_MASK[way][bit_index]);
    end
    return result;
  endfunction

endpackage
