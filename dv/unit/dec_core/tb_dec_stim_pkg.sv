// Decoder test stimulus

package tb_dec_stim_pkg;
  import ndb_code_pkg::*;
  import ndb_encoder_pkg::*;

  // Hard LLR of the default table of sense count 1
  localparam int HARD_MAGNITUDE = 8;
  localparam int LLR_LIMIT = 15;

  // Read windows of the accuracy channel, in units of the signal amplitude
  localparam real WINDOW_1 = 0.22;
  localparam real WINDOW_2 = 0.53;
  localparam real TWO_PI = 6.283185307179586;

  // LLR magnitude by soft bits {s2, s1}
  typedef int soft_table_t[4];

  // Exact LLRs at the reference rate in LLR units, the defaults of sense counts 3 and 2
  // The corrected mode needs LLRs on this scale to combine 43 edges without losing them.
  localparam soft_table_t REFERENCE_TABLE = '{2, 7, 15, 15};
  localparam soft_table_t TWO_LEVEL_TABLE = '{2, 11, 11, 11};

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

    // Standard normal by the Box-Muller transform
    function real normal();
      real radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
      return radius * $cos(TWO_PI * uniform());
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

    // Gaussian channel read with the given sense count, bins mapped through a table
    function void make_read(tb_rng rng, real sigma, int levels, soft_table_t magnitudes);
      errors = 0;
      for (int c = 0; c < CODE_COLUMNS; c++) begin
        for (int i = 0; i < CODE_Z; i++) begin
          real received = (sent[c][i] ? -1.0 : 1.0) + sigma * rng.normal();
          real magnitude = received < 0.0 ? -received : received;
          bit  hard = received < 0.0;
          int  soft_bits = 0;
          if (levels >= 2 && magnitude > WINDOW_1) soft_bits |= 1;
          if (levels >= 3 && magnitude > WINDOW_2) soft_bits |= 2;
          if (hard != sent[c][i]) errors++;
          llr[c][i] = byte'(hard ? -magnitudes[soft_bits] : magnitudes[soft_bits]);
        end
      end
    endfunction

    function void build_read(longint unsigned seed, real sigma, int levels,
                             soft_table_t magnitudes);
      tb_rng rng = new(seed);
      make_codeword(rng, 0);
      make_read(rng, sigma, levels, magnitudes);
    endfunction

    function void build_hard(longint unsigned seed, int flips, int magnitude);
      tb_rng rng = new(seed);
      make_codeword(rng, 0);
      make_bsc(rng, flips, magnitude);
    endfunction

    function void build(longint unsigned seed, channel_e channel, int flips, real mean, real sigma);
      tb_rng rng = new(seed);
      make_codeword(rng, 0);
      if (channel == CHANNEL_BSC) make_bsc(rng, flips, HARD_MAGNITUDE);
      else make_soft(rng, mean, sigma);
    endfunction
  endclass

endpackage
