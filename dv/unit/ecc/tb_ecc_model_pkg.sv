package tb_ecc_model_pkg;

  localparam int N = 80;
  localparam int K = 64;
  localparam int NROOTS = 16;
  localparam int T = 8;

  typedef bit [7:0] sym_t;
  typedef sym_t word_t[N];
  typedef sym_t syn_t[NROOTS];

  sym_t exp_table[512];
  int log_table[256];
  sym_t generator[NROOTS+1];

  function automatic sym_t mul(sym_t a, sym_t b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic sym_t inv(sym_t a);
    return exp_table[255-log_table[a]];
  endfunction

  function automatic sym_t alpha_pow(int e);
    e = e % 255;
    if (e < 0) e += 255;
    return exp_table[e];
  endfunction

  // field tables and generator polynomial, ascending degree
  function automatic void init();
    int   value;
    sym_t next  [NROOTS+1];
    value = 1;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = sym_t'(value);
      log_table[value] = i;
      value = value << 1;
      if (value >= 256) value = value ^ 'h11d;
    end
    for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];
    foreach (generator[i]) generator[i] = 0;
    generator[0] = 1;
    for (int r = 1; r <= NROOTS; r++) begin
      foreach (next[i]) next[i] = mul(generator[i], alpha_pow(r));
      for (int i = 1; i <= NROOTS; i++) next[i] ^= generator[i-1];
      generator = next;
    end
  endfunction

  // word element i is the coefficient of x^(79-i)
  function automatic word_t encode(sym_t message[K]);
    word_t word;
    sym_t  remainder[NROOTS];
    sym_t  feedback;
    foreach (remainder[j]) remainder[j] = 0;
    for (int i = 0; i < K; i++) begin
      feedback = message[i] ^ remainder[NROOTS-1];
      for (int j = NROOTS - 1; j > 0; j--)
      remainder[j] = remainder[j-1] ^ mul(feedback, generator[j]);
      remainder[0] = mul(feedback, generator[0]);
    end
    for (int i = 0; i < K; i++) word[i] = message[i];
    for (int j = 0; j < NROOTS; j++) word[K+j] = remainder[NROOTS-1-j];
    return word;
  endfunction

  function automatic syn_t syndromes(word_t word);
    syn_t s;
    for (int r = 1; r <= NROOTS; r++) begin
      sym_t acc;
      acc = 0;
      for (int i = 0; i < N; i++) acc = mul(acc, alpha_pow(r)) ^ word[i];
      s[r-1] = acc;
    end
    return s;
  endfunction

  function automatic bit syndrome_zero(syn_t s);
    foreach (s[i]) if (s[i] != 0) return 0;
    return 1;
  endfunction

  // erasure locator of a device, prod(1 + alpha^p x) over its eight powers, ascending
  function automatic void erase_locator(int dev, output sym_t gamma[NROOTS+1]);
    foreach (gamma[i]) gamma[i] = 0;
    gamma[0] = 1;
    for (int j = 0; j < 8; j++) begin
      sym_t root;
      root = alpha_pow(N - 1 - (8 * dev + j));
      for (int i = NROOTS; i > 0; i--) gamma[i] ^= mul(root, gamma[i-1]);
    end
  endfunction

  // berlekamp-massey with inverses, started from the erasure locator when a device is
  // marked (dev >= 0), chien over the 80 positions, forney
  function automatic bit decode_marked(input word_t received, input int dev,
                                       output word_t corrected, output int roots);
    syn_t s;
    sym_t c[NROOTS+1];
    sym_t b[NROOTS+1];
    sym_t tmp[NROOTS+1];
    sym_t omega[NROOTS];
    int erasures;
    int length;
    int shift;
    sym_t b_disc;
    corrected = received;
    roots = 0;
    s = syndromes(received);
    if (syndrome_zero(s)) return 1;
    erasures = (dev >= 0) ? 8 : 0;
    foreach (c[i]) c[i] = 0;
    c[0] = 1;
    if (dev >= 0) erase_locator(dev, c);
    b = c;
    length = erasures;
    shift = 1;
    b_disc = 1;
    for (int n = erasures; n < NROOTS; n++) begin
      sym_t d;
      sym_t coef;
      d = s[n];
      for (int i = 1; i <= length; i++) d ^= mul(c[i], s[n-i]);
      if (d == 0) begin
        shift++;
      end else begin
        coef = mul(d, inv(b_disc));
        tmp  = c;
        for (int i = 0; i + shift <= NROOTS; i++) c[i+shift] ^= mul(coef, b[i]);
        if (2 * length <= n + erasures) begin
          length = n + 1 + erasures - length;
          b = tmp;
          b_disc = d;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    if (length > erasures + (NROOTS - erasures) / 2) return 0;
    for (int i = length + 1; i <= NROOTS; i++) if (c[i] != 0) return 0;
    if (c[length] == 0) return 0;
    for (int k = 0; k < NROOTS; k++) begin
      omega[k] = 0;
      for (int i = 0; i <= k && i <= length; i++) omega[k] ^= mul(c[i], s[k-i]);
    end
    for (int p = 0; p < N; p++) begin
      sym_t x;
      sym_t value;
      sym_t deriv;
      sym_t num;
      x = alpha_pow(-p);
      value = 0;
      for (int i = length; i >= 0; i--) value = mul(value, x) ^ c[i];
      if (value == 0) begin
        deriv = 0;
        for (int i = 1; i <= length; i += 2) deriv ^= mul(c[i], alpha_pow(-p * (i - 1)));
        num = 0;
        for (int k = 0; k < NROOTS; k++) num ^= mul(omega[k], alpha_pow(-p * k));
        if (deriv == 0) begin
          corrected = received;
          return 0;
        end
        corrected[N-1-p] ^= mul(num, inv(deriv));
        roots++;
      end
    end
    if (roots != length) begin
      corrected = received;
      return 0;
    end
    return 1;
  endfunction

  function automatic bit decode(input word_t received, output word_t corrected, output int errors);
    return decode_marked(received, -1, corrected, errors);
  endfunction

  // the marked device's symbols solved from S1..S8 alone, then 1 when every syndrome of
  // the filled word is zero
  function automatic bit erase_fill(input word_t received, input int dev, output word_t filled);
    syn_t s;
    sym_t gamma[NROOTS+1];
    sym_t omega[8];
    filled = received;
    s = syndromes(received);
    erase_locator(dev, gamma);
    for (int k = 0; k < 8; k++) begin
      omega[k] = 0;
      for (int i = 0; i <= k; i++) omega[k] ^= mul(gamma[i], s[k-i]);
    end
    for (int j = 0; j < 8; j++) begin
      int   p;
      sym_t x;
      sym_t deriv;
      sym_t num;
      p = N - 1 - (8 * dev + j);
      x = alpha_pow(-p);
      deriv = 0;
      for (int i = 1; i <= 8; i += 2) deriv ^= mul(gamma[i], alpha_pow(-p * (i - 1)));
      num = 0;
      for (int k = 0; k < 8; k++) num ^= mul(omega[k], alpha_pow(-p * k));
      filled[8*dev+j] ^= mul(num, inv(deriv));
    end
    return syndrome_zero(syndromes(filled));
  endfunction

  // poison inverts every check symbol
  function automatic word_t poison_word(word_t word);
    for (int i = K; i < N; i++) word[i] = ~word[i];
    return word;
  endfunction

  // wiring between a burst, a line and a codeword
  function automatic word_t burst_to_word(bit [639:0] burst);
    word_t word;
    for (int bit_index = 0; bit_index < 640; bit_index++) begin
      int beat;
      int lane;
      int device;
      int half;
      beat = bit_index / 40;
      lane = bit_index % 40;
      device = lane / 4;
      half = beat % 2;
      word[8*device+beat/2][4*half+lane%4] = burst[bit_index];
    end
    return word;
  endfunction

  function automatic bit [639:0] word_to_burst(word_t word);
    bit [639:0] burst;
    for (int bit_index = 0; bit_index < 640; bit_index++) begin
      int beat;
      int lane;
      beat = bit_index / 40;
      lane = bit_index % 40;
      burst[bit_index] = word[8*(lane/4)+beat/2][4*(beat%2)+lane%4];
    end
    return burst;
  endfunction

  function automatic bit [511:0] burst_to_line(bit [639:0] burst);
    bit [511:0] line;
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      line[8*byte_index+:8] = burst[40*(byte_index/4)+8*(byte_index%4)+:8];
    end
    return line;
  endfunction

  function automatic bit [639:0] line_to_burst(bit [511:0] line);
    bit [639:0] burst;
    word_t word;
    sym_t message[K];
    burst = '0;
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      burst[40*(byte_index/4)+8*(byte_index%4)+:8] = line[8*byte_index+:8];
    end
    word = burst_to_word(burst);
    for (int i = 0; i < K; i++) message[i] = word[i];
    return word_to_burst(encode(message));
  endfunction

  function automatic word_t hex_to_word(bit [639:0] value);
    word_t word;
    for (int i = 0; i < N; i++) word[i] = value[8*i+:8];
    return word;
  endfunction

  function automatic bit [639:0] word_to_hex(word_t word);
    bit [639:0] value;
    for (int i = 0; i < N; i++) value[8*i+:8] = word[i];
    return value;
  endfunction

endpackage
