// Decoder test stimulus

package tb_dec_stim_pkg;
  import ndb_code_pkg::*;
  import ndb_encoder_pkg::*;

  localparam int HARD_MAGNITUDE = 12;
  localparam int LLR_LIMIT = 15;

  typedef byte llr_block_t[CODE_COLUMNS][CODE_Z];

  // Kinds of channel
  typedef enum int {
    CHANNEL_BSC,
    CHANNEL_SOFT
  } channel_e;

  // Simulator-independent generator, so that a seed gives the same word everywhere
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      void'(next());
    endfunction

    // Step splitmix64
    function longint unsigned next();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned wide_limit = 64'(limit);
      return 32'(next() % wide_limit);
    endfunction

    // Uniform in [0, 1)
    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction
  endclass

  // One test word: codeword and the channel LLRs seen for it
  class tb_word;
    codeword_t  sent;
    llr_block_t llr;
    int         errors;

    // Draw a random payload, or all zeros, and encode it
    function void make_codeword(tb_rng rng, bit zero);
      for (int c = 0; c < CODE_COLUMNS; c++) sent[c] = '0;
      if (!zero) begin
        for (int c = 0; c < CODE_INFO_COLUMNS; c++) begin
          for (int w = 0; w < CODE_Z / 64; w++) sent[c][w*64+:64] = rng.next();
        end
      end
      encode(sent);
    endfunction

    // Hard LLRs with a given number of distinct flipped bits
    function void make_bsc(tb_rng rng, int flips, int magnitude);
      bit flipped[CODE_COLUMNS][CODE_Z];
      for (int c = 0; c < CODE_COLUMNS; c++) for (int i = 0; i < CODE_Z; i++) flipped[c][i] = 0;
      errors = 0;
      while (errors < flips) begin
        int unsigned bit_index = rng.below(CODE_COLUMNS * CODE_Z);
        int c = int'(bit_index / CODE_Z);
        int i = int'(bit_index % CODE_Z);
        if (!flipped[c][i]) begin
          flipped[c][i] = 1;
          errors++;
        end
      end
      for (int c = 0; c < CODE_COLUMNS; c++) begin
        for (int i = 0; i < CODE_Z; i++) begin
          llr[c][i] = byte'((sent[c][i] ^ flipped[c][i]) ? -magnitude : magnitude);
        end
      end
    endfunction

    // Soft LLRs: mean plus a bell-shaped draw (sum of four uniforms), quantized
    function void make_soft(tb_rng rng, real mean, real sigma);
      errors = 0;
      for (int c = 0; c < CODE_COLUMNS; c++) begin
        for (int i = 0; i < CODE_Z; i++) begin
          real noise = rng.uniform() + rng.uniform() + rng.uniform() + rng.uniform() - 2.0;
          real value = mean + sigma * noise * 1.7320508;
          int  quantized = int'($floor(value + 0.5));
          if (quantized > LLR_LIMIT) quantized = LLR_LIMIT;
          if (quantized < -LLR_LIMIT) quantized = -LLR_LIMIT;
          if (sent[c][i]) quantized = -quantized;
          if ((quantized < 0) != sent[c][i]) errors++;
          llr[c][i] = byte'(quantized);
        end
      end
    endfunction

    function void build(longint unsigned seed, channel_e channel, int flips, real mean, real sigma);
      tb_rng rng = new(seed);
      make_codeword(rng, 0);
      if (channel == CHANNEL_BSC) make_bsc(rng, flips, HARD_MAGNITUDE);
      else make_soft(rng, mean, sigma);
    endfunction
  endclass

endpackage
