// Arcata-FEC reference model

package acf_model_pkg;

  import acf_pkg::*;

  // Transmit timing constants of the interface specification
  localparam int L_TX = 10;
  localparam int L_GCC = 7;
  localparam int L_CFG = 12;

  localparam int BCH_LEN = CW_LEN - 1;
  localparam int EXT_POS = CW_LEN - 1;
  localparam int ENC_CHUNKS = (CW_INFO + 7) / 8;
  localparam int SYN_CHUNKS = CW_LEN / 8;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [INFO_W-1:0] info_t;
  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [CW_LEN-1:0] codeword_t;
  typedef logic [CW_INFO-1:0] cw_info_t;
  typedef logic [BCH_PAR_W-1:0] bch_parity_t;
  typedef logic [SYN_W-1:0] syndrome_t;

  typedef line_t frame_words_t[WORDS_PER_FRAME];
  typedef info_t frame_info_t[WORDS_PER_FRAME];
  typedef row_t block_t[ROW_W];
  typedef client_t frame_slots_t[SLOTS_PER_FRAME];

  // Read the two staircase blocks of the galois vectors, one row a line
  function automatic void read_stc_blocks(string path, string bench, output block_t blocks[2]);
    int fd;
    int row;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s", bench, path);
    row = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", blocks[row/ROW_W][row%ROW_W]) != 1)
        $fatal(1, "%s: bad block line %s", bench, line);
      row++;
    end
    $fclose(fd);
    if (row != 2 * ROW_W) $fatal(1, "%s: %0d block rows, expected %0d", bench, row, 2 * ROW_W);
  endfunction

  typedef struct {
    bit fail;
    int count;
    int pos[MAX_FLIPS];
  } decode_result_t;

  // Line word in which slot j starts
  function automatic int slot_word(int slot);
    return (OH_BITS + CLIENT_W * slot) / INFO_W;
  endfunction

  // Count the channels of a channelization value, 0 to 2 being 1x400G, 2x200G and 4x100G
  function automatic int chan_number(logic [1:0] chan);
    case (chan)
      2'd1: return 2;
      2'd2: return 4;
      default: return 1;
    endcase
  endfunction

  // x^31 + x^28 + 1 sequence, also the line PRBS31
  class acf_lfsr31;
    logic [LFSR_W-1:0] history;

    function new();
      restart();
    endfunction

    function void restart();
      history = '1;
    endfunction

    function bit next_bit();
      bit value;
      value   = history[LFSR_TAP-1] ^ history[LFSR_W-1];
      history = {history[LFSR_W-2:0], value};
      return value;
    endfunction

    function line_t next_word();
      line_t word;
      for (int i = 0; i < LINE_W; i++) word[i] = next_bit();
      return word;
    endfunction
  endclass

  // GF(2^11) arithmetic by log tables
  class acf_gf;
    int exp_table[2*GF_ORDER];
    int log_table[1<<GF_M];

    function new();
      int value;
      value = 1;
      for (int i = 0; i < GF_ORDER; i++) begin
        exp_table[i] = value;
        exp_table[i+GF_ORDER] = value;
        log_table[value] = i;
        value = value << 1;
        if (value >= (1 << GF_M)) value = value ^ int'(GF_POLY);
      end
      log_table[0] = -1;
    endfunction

    function int mul(int a, int b);
      if (a == 0 || b == 0) return 0;
      return exp_table[log_table[a]+log_table[b]];
    endfunction

    function int div(int a, int b);
      if (a == 0) return 0;
      return exp_table[log_table[a]-log_table[b]+GF_ORDER];
    endfunction

    function int alpha_pow(int e);
      int reduced;
      // Keep the modulo signed, GF_ORDER is unsigned
      reduced = e % int'(GF_ORDER);
      if (reduced < 0) reduced += int'(GF_ORDER);
      return exp_table[reduced];
    endfunction
  endclass

  // Extended shortened BCH component code
  class acf_bch;
    acf_gf gf;
    logic [BCH_PAR_W:0] generator;
    bch_parity_t enc_table[ENC_CHUNKS][256];
    syndrome_t syn_table[SYN_CHUNKS][256];

    function new();
      gf = new();
      build_generator();
      build_tables();
    endfunction

    // Multiply the minimal polynomials of alpha, alpha^3 and alpha^5
    function void build_generator();
      logic [BCH_PAR_W:0] product;
      product = 1;
      for (int k = 1; k <= 5; k += 2) begin
        int coef[GF_M+1];
        int root;
        logic [GF_M:0] minimal;
        logic [BCH_PAR_W:0] next;
        coef[0] = 1;
        for (int d = 1; d <= GF_M; d++) coef[d] = 0;
        root = k;
        for (int j = 0; j < GF_M; j++) begin
          int beta;
          beta = gf.alpha_pow(root);
          for (int d = GF_M; d >= 1; d--) coef[d] = coef[d-1] ^ gf.mul(coef[d], beta);
          coef[0] = gf.mul(coef[0], beta);
          root = (root * 2) % GF_ORDER;
        end
        for (int d = 0; d <= GF_M; d++) begin
          if (coef[d] > 1) $fatal(1, "acf_bch: minimal polynomial not binary");
          minimal[d] = coef[d][0];
        end
        next = '0;
        for (int d = 0; d <= GF_M; d++) if (minimal[d]) next ^= product << d;
        product = next;
      end
      generator = product;
    endfunction

    // Fill the remainder and syndrome tables by byte
    function void build_tables();
      bch_parity_t position_parity[CW_INFO];
      syndrome_t position_syndrome[CW_LEN];
      logic [BCH_PAR_W:0] remainder;

      remainder = {1'b0, generator[BCH_PAR_W-1:0]};
      for (int i = CW_INFO - 1; i >= 0; i--) begin
        for (int j = 0; j < BCH_PAR_W; j++) position_parity[i][j] = remainder[BCH_PAR_W-1-j];
        remainder = remainder << 1;
        if (remainder[BCH_PAR_W]) remainder ^= generator;
      end

      for (int i = 0; i < CW_LEN; i++) position_syndrome[i] = position_syndrome_of(i);

      for (int chunk = 0; chunk < ENC_CHUNKS; chunk++)
      for (int value = 0; value < 256; value++) begin
        enc_table[chunk][value] = '0;
        for (int b = 0; b < 8; b++)
        if (value[b] && 8 * chunk + b < CW_INFO)
          enc_table[chunk][value] ^= position_parity[8*chunk+b];
      end

      for (int chunk = 0; chunk < SYN_CHUNKS; chunk++)
      for (int value = 0; value < 256; value++) begin
        syn_table[chunk][value] = '0;
        for (int b = 0; b < 8; b++)
        if (value[b]) syn_table[chunk][value] ^= position_syndrome[8*chunk+b];
      end
    endfunction

    function syndrome_t position_syndrome_of(int pos);
      syndrome_t value;
      int e;
      value = '0;
      value[SYN_W-1] = 1'b1;
      if (pos < BCH_LEN) begin
        e = BCH_LEN - 1 - pos;
        value[GF_M-1:0] = GF_M'(gf.alpha_pow(e));
        value[2*GF_M-1:GF_M] = GF_M'(gf.alpha_pow(3 * e));
        value[3*GF_M-1:2*GF_M] = GF_M'(gf.alpha_pow(5 * e));
      end
      return value;
    endfunction

    function codeword_t encode(cw_info_t info);
      logic [8*ENC_CHUNKS-1:0] padded;
      bch_parity_t parity;
      codeword_t word;
      padded = {{(8 * ENC_CHUNKS - CW_INFO) {1'b0}}, info};
      parity = '0;
      for (int chunk = 0; chunk < ENC_CHUNKS; chunk++)
      parity ^= enc_table[chunk][padded[8*chunk+:8]];
      word[CW_INFO-1:0] = info;
      word[EXT_POS-1:CW_INFO] = parity;
      word[EXT_POS] = ^{info, parity};
      return word;
    endfunction

    function syndrome_t syndrome(codeword_t word);
      syndrome_t value;
      value = '0;
      for (int chunk = 0; chunk < SYN_CHUNKS; chunk++) value ^= syn_table[chunk][word[8*chunk+:8]];
      return value;
    endfunction

    static function decode_result_t failure();
      decode_result_t result;
      result.fail  = 1'b1;
      result.count = 0;
      for (int k = 0; k < MAX_FLIPS; k++) result.pos[k] = 0;
      return result;
    endfunction

    // Bounded-distance decode: Berlekamp-Massey, Chien search, parity rule
    function decode_result_t decode(syndrome_t syn);
      decode_result_t result;
      int s[7];
      int locator[7];
      int previous[7];
      int saved[7];
      int degree;
      int shift;
      int last_discrepancy;
      int found;
      syndrome_t check;
      bit parity;

      result.fail  = 1'b0;
      result.count = 0;
      for (int k = 0; k < MAX_FLIPS; k++) result.pos[k] = 0;
      parity = syn[SYN_W-1];

      s[1]   = int'(syn[GF_M-1:0]);
      s[3]   = int'(syn[2*GF_M-1:GF_M]);
      s[5]   = int'(syn[3*GF_M-1:2*GF_M]);
      s[2]   = gf.mul(s[1], s[1]);
      s[4]   = gf.mul(s[2], s[2]);
      s[6]   = gf.mul(s[3], s[3]);

      // Find the error locator
      for (int d = 0; d < 7; d++) begin
        locator[d]  = 0;
        previous[d] = 0;
      end
      locator[0] = 1;
      previous[0] = 1;
      degree = 0;
      shift = 1;
      last_discrepancy = 1;
      for (int n = 0; n < 6; n++) begin
        int discrepancy;
        int scale;
        discrepancy = s[n+1];
        for (int i = 1; i <= degree; i++) discrepancy ^= gf.mul(locator[i], s[n+1-i]);
        if (discrepancy == 0) begin
          shift++;
          continue;
        end
        scale = gf.div(discrepancy, last_discrepancy);
        saved = locator;
        for (int d = 0; d + shift < 7; d++) locator[d+shift] ^= gf.mul(scale, previous[d]);
        if (2 * degree <= n) begin
          degree = n + 1 - degree;
          previous = saved;
          last_discrepancy = discrepancy;
          shift = 1;
        end else begin
          shift++;
        end
      end
      if (degree > MAX_FLIPS) return failure();

      // Search the roots over the unshortened positions
      found = 0;
      for (int pos = 0; pos < BCH_LEN && degree > 0; pos++) begin
        int e;
        int sum;
        e   = BCH_LEN - 1 - pos;
        sum = 0;
        for (int d = 0; d <= degree; d++) sum ^= gf.mul(locator[d], gf.alpha_pow(-e * d));
        if (sum == 0) begin
          if (found < MAX_FLIPS) result.pos[found] = pos;
          found++;
        end
      end
      if (found != degree) return failure();

      // Confirm the syndrome of the located pattern
      check = '0;
      for (int k = 0; k < found; k++) check ^= position_syndrome_of(result.pos[k]);
      if (check[SYN_W-2:0] != syn[SYN_W-2:0]) return failure();

      // Apply the extended parity rule
      result.count = found;
      if (bit'(found & 1) != parity) begin
        if (found == MAX_FLIPS) return failure();
        result.pos[found] = EXT_POS;
        result.count = found + 1;
      end
      return result;
    endfunction
  endclass

  // Syndrome of a one at every codeword position
  function automatic void position_syndromes(output syndrome_t table_out[CW_LEN]);
    acf_bch code;
    code = new();
    foreach (table_out[pos]) table_out[pos] = code.position_syndrome_of(pos);
  endfunction

  // Per-frame transmit inputs
  class acf_tx_frame;
    logic [OH_FC_W-1:0] counter;
    mode_id_t mode;
    bit bdi;
    logic [OH_BEI_W-1:0] bei;
    int gcc_count;
    logic [7:0] gcc[GCC_BYTES_PER_FRAME];
    frame_slots_t slots;

    function new();
      counter = '0;
      mode = '0;
      bdi = 1'b0;
      bei = '0;
      gcc_count = 0;
      foreach (gcc[n]) gcc[n] = '0;
      foreach (slots[j]) slots[j] = '0;
    endfunction
  endclass

  // Framer, scrambler and staircase encoder
  class acf_tx_model;
    acf_bch bch;
    frame_info_t scramble_mask;
    block_t previous_cols;

    function new(acf_bch code);
      acf_lfsr31 lfsr;
      bch  = code;
      lfsr = new();
      foreach (scramble_mask[k]) scramble_mask[k] = '0;
      for (int n = SCRAMBLE_LSB; n < FRAME_INFO_BITS; n++)
        scramble_mask[n/INFO_W][n%INFO_W] = lfsr.next_bit();
      restart();
    endfunction

    // Start again from B_(-1) all zeros
    function void restart();
      foreach (previous_cols[r]) previous_cols[r] = '0;
    endfunction

    static function void put_bits(ref frame_info_t info, input int start,
                                  input logic [CLIENT_W-1:0] value, input int width);
      for (int i = 0; i < width; i++) info[(start+i)/INFO_W][(start+i)%INFO_W] = value[i];
    endfunction

    static function logic [CLIENT_W-1:0] get_bits(const ref frame_info_t info, input int start,
                                                  input int width);
      logic [CLIENT_W-1:0] value;
      value = '0;
      for (int i = 0; i < width; i++) value[i] = info[(start+i)/INFO_W][(start+i)%INFO_W];
      return value;
    endfunction

    // Information bits of a frame before scrambling
    function void frame_info(acf_tx_frame frame, output frame_info_t info);
      foreach (info[k]) info[k] = '0;
      put_bits(info, OH_MARKER_LSB, CLIENT_W'(MARKER), OH_MARKER_W);
      put_bits(info, OH_FC_LSB, CLIENT_W'(frame.counter), OH_FC_W);
      put_bits(info, OH_MODE_LSB, CLIENT_W'(frame.mode), OH_MODE_W);
      put_bits(info, OH_BDI_LSB, CLIENT_W'(frame.bdi), OH_BDI_W);
      put_bits(info, OH_BEI_LSB, CLIENT_W'(frame.bei), OH_BEI_W);
      put_bits(info, OH_GCC_CNT_LSB, CLIENT_W'(frame.gcc_count), OH_GCC_CNT_W);
      for (int n = 0; n < frame.gcc_count; n++)
      put_bits(info, OH_GCC_LSB + 8 * n, CLIENT_W'(frame.gcc[n]), 8);
      for (int j = 0; j < SLOTS_PER_FRAME; j++)
      put_bits(info, OH_BITS + CLIENT_W * j, frame.slots[j], CLIENT_W);
    endfunction

    // Encode one frame and advance the staircase
    function void encode_frame(acf_tx_frame frame, output frame_words_t words);
      frame_info_t info;
      block_t rows;
      frame_info(frame, info);
      foreach (info[k]) info[k] ^= scramble_mask[k];

      for (int r = 0; r < ROW_W; r++) begin
        logic [ROW_INFO_W-1:0] row_info;
        codeword_t word;
        row_info = (r % 2 == 0) ? info[r/2][ROW_INFO_W-1:0] : info[r/2][INFO_W-1:ROW_INFO_W];
        word = bch.encode({row_info, previous_cols[r]});
        rows[r] = word[CW_LEN-1:ROW_W];
        if (frame.mode.fec_bypass) rows[r][ROW_W-1:ROW_INFO_W] = '0;
      end

      foreach (words[k]) words[k] = {rows[2*k+1], rows[2*k]};

      // Keep the block as sent for the next set
      for (int r = 0; r < ROW_W; r++)
      for (int i = 0; i < ROW_W; i++) previous_cols[r][i] = rows[i][r];
    endfunction

    // Unscrambled information bits of a received or observed frame
    function void recover_info(const ref frame_words_t words, output frame_info_t info);
      foreach (words[k])
      info[k] = {words[k][ROW_W+ROW_INFO_W-1:ROW_W], words[k][ROW_INFO_W-1:0]} ^ scramble_mask[k];
    endfunction

    // Fields of an observed frame
    function void parse_frame(const ref frame_words_t words, input acf_tx_frame frame,
                              output logic [OH_MARKER_W-1:0] marker);
      frame_info_t info;
      recover_info(words, info);
      marker = OH_MARKER_W'(get_bits(info, OH_MARKER_LSB, OH_MARKER_W));
      frame.counter = OH_FC_W'(get_bits(info, OH_FC_LSB, OH_FC_W));
      frame.mode = mode_id_t'(get_bits(info, OH_MODE_LSB, OH_MODE_W));
      frame.bdi = get_bits(info, OH_BDI_LSB, 1) != 0;
      frame.bei = OH_BEI_W'(get_bits(info, OH_BEI_LSB, OH_BEI_W));
      frame.gcc_count = int'(get_bits(info, OH_GCC_CNT_LSB, OH_GCC_CNT_W));
      for (int n = 0; n < GCC_BYTES_PER_FRAME; n++)
      frame.gcc[n] = 8'(get_bits(info, OH_GCC_LSB + 8 * n, 8));
      for (int j = 0; j < SLOTS_PER_FRAME; j++)
      frame.slots[j] = get_bits(info, OH_BITS + CLIENT_W * j, CLIENT_W);
    endfunction
  endclass

  // Line stage settings of one frame
  typedef struct {
    bit prbs_en;
    bit loopback;
    bit ratio_en;
    int gap;
    bit burst_en;
    int burst_pos;
    int burst_len;
    int burst_word;
  } line_cfg_t;

  // PRBS generator, error insertion and line loopback
  class acf_line_model;
    acf_lfsr31 prbs;
    line_cfg_t cfg;
    int next_flip;

    function new();
      prbs = new();
      cfg = '{default: 0};
      cfg.gap = 100;
      next_flip = 0;
    endfunction

    // Take new settings at a frame start
    function void start_frame(line_cfg_t next);
      int gap;
      gap = next.gap < 100 ? 100 : next.gap;
      next.gap = gap;
      if (next.prbs_en && !cfg.prbs_en) prbs.restart();
      if (next.ratio_en && (!cfg.ratio_en || next.gap != cfg.gap)) next_flip = gap - 1;
      cfg = next;
    endfunction

    // Advance the generator and the error groups under loopback too, because
    // both run on behind the looped words as if their own words were sent
    function line_t word(line_t encoded, line_t looped, int index);
      line_t value;
      line_t flips;
      value = cfg.prbs_en ? prbs.next_word() : encoded;
      flips = '0;
      if (cfg.ratio_en) begin
        while (next_flip < LINE_W) begin
          flips[next_flip] = 1'b1;
          next_flip += cfg.gap;
        end
        next_flip -= LINE_W;
      end
      if (cfg.burst_en && index == cfg.burst_word)
        for (int b = cfg.burst_pos; b < cfg.burst_pos + cfg.burst_len && b < LINE_W; b++)
        flips[b] = 1'b1;
      if (cfg.loopback) return looped;
      return value ^ flips;
    endfunction
  endclass

  // Transmit mode sequencer, one call per frame
  class acf_mode_seq;
    logic [1:0] cur_chan;
    logic [1:0] ann_chan;
    int ann_left;

    function void restart(logic [1:0] chan);
      cur_chan = chan == CHAN_RSVD ? CHAN_1X400 : chan;
      ann_chan = '0;
      ann_left = 0;
    endfunction

    // Mode ID of the next frame, given its counter and the CHAN register
    function mode_id_t next_frame(logic [OH_FC_W-1:0] counter, logic [1:0] chan, bit bypass,
                                  bit first);
      mode_id_t mode;
      if (first) begin
        restart(chan);
      end else if (ann_left != 0) begin
        ann_left--;
        if (ann_left == 0) cur_chan = ann_chan;
      end else if (chan != cur_chan && chan != CHAN_RSVD) begin
        ann_chan = chan;
        ann_left = 3;
      end
      mode = '0;
      mode.cur_chan = cur_chan;
      mode.fec_bypass = bypass;
      mode.ann_valid = ann_left != 0;
      mode.ann_chan = ann_left != 0 ? ann_chan : 2'd0;
      mode.ann_fc = ann_left != 0 ? 8'(counter + 32'(ann_left)) : 8'd0;
      return mode;
    endfunction
  endclass

endpackage
