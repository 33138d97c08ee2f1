// Reference model of the stripe layout, the RS(10,8) code and the address key

typedef bit [9:0][7:0] sf_cw_t;
typedef sf_cw_t [7:0]  sf_chan_cws_t;
typedef bit [7:0][7:0] sf_hash_t;

typedef struct packed {
  sf_chan_cws_t  cw;
  bit [7:0]      ue;
  bit [7:0]      corr;
  bit [7:0][3:0] corr_dev;
} sf_chan_dec_t;

class sf_ref_code;
  bit [7:0] gf_exp[512];
  bit [7:0] gf_log[256];
  bit [7:0] gen1;
  bit [7:0] gen0;

  localparam bit [7:0] ChanFactor[5] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h0f};

  function new(string dir);
    load_table({dir, "/gf_exp.hex"}, 512, 1);
    load_table({dir, "/gf_log.hex"}, 256, 0);

    // g(x) = (x + a)(x + a^2)
    gen1 = gf_exp[1] ^ gf_exp[2];
    gen0 = gf_exp[3];
  endfunction

  local function void load_table(string path, int count, bit exp_table);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) sf_tb_report::fail($sformatf("cannot open %s", path));
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) sf_tb_report::fail($sformatf("short table %s", path));
      if (exp_table) gf_exp[i] = 8'(value);
      else gf_log[i] = 8'(value);
    end
    $fclose(fd);
  endfunction

  // GF(2^8) arithmetic
  function bit [7:0] mul(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[int'(gf_log[a]) + int'(gf_log[b])];
  endfunction

  function bit [7:0] div(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[int'(gf_log[a]) + 255 - int'(gf_log[b])];
  endfunction

  // Symbol i of a codeword is the coefficient of x^(9-i)
  function bit [7:0] locator(int symbol);
    return gf_exp[9 - symbol];
  endfunction

  function sf_cw_t encode(sf_cw_t message);
    bit [7:0] r1;
    bit [7:0] r0;
    bit [7:0] feedback;
    sf_cw_t   cw;
    r1 = 0;
    r0 = 0;
    for (int i = 0; i < 8; i++) begin
      feedback = message[i] ^ r1;
      r1 = r0 ^ mul(feedback, gen1);
      r0 = mul(feedback, gen0);
    end
    cw = message;
    cw[8] = r1;
    cw[9] = r0;
    return cw;
  endfunction

  function void syndromes(sf_cw_t r, output bit [7:0] s1, output bit [7:0] s2);
    s1 = 0;
    s2 = 0;
    for (int i = 0; i < 10; i++) begin
      s1 ^= mul(r[i], gf_exp[9 - i]);
      s2 ^= mul(r[i], gf_exp[2 * (9 - i)]);
    end
  endfunction

  // Decode one key-free codeword with up to two marked symbols
  function void decode(sf_cw_t r, int marks, int mark0, int mark1, output sf_cw_t c, output bit ue,
                       output bit corr, output int corr_dev);
    bit [7:0] s1;
    bit [7:0] s2;
    bit [7:0] x1;
    bit [7:0] x2;
    bit [7:0] e1;
    bit [7:0] e2;
    int       power;

    syndromes(r, s1, s2);
    c        = r;
    ue       = 0;
    corr     = 0;
    corr_dev = 0;
    case (marks)
      0: begin
        if (s1 == 0 && s2 == 0) return;
        if (s1 == 0 || s2 == 0) begin
          ue = 1;
          return;
        end
        power = int'(gf_log[div(s2, s1)]);
        if (power > 9) begin
          ue = 1;
          return;
        end
        e1 = div(mul(s1, s1), s2);
        corr_dev = 9 - power;
        c[corr_dev] ^= e1;
        corr = 1;
      end
      1: begin
        x1 = locator(mark0);
        e1 = div(s1, x1);
        if (s2 != mul(e1, mul(x1, x1))) begin
          ue = 1;
          return;
        end
        c[mark0] ^= e1;
      end
      default: begin
        x1 = locator(mark0);
        x2 = locator(mark1);
        e1 = div(mul(s1, x2) ^ s2, mul(x1, x1 ^ x2));
        e2 = div(s1 ^ mul(e1, x1), x2);
        c[mark0] ^= e1;
        c[mark1] ^= e2;
      end
    endcase
  endfunction

  // Address key
  function sf_hash_t hash(dram_addr_t addr);
    bit [31:0] word;
    sf_hash_t  h;
    word = {2'(addr.rank), 3'(addr.bg), 2'(addr.bank), 18'(addr.row), 7'(addr.col)};
    for (int w = 0; w < 8; w++) h[w] = {word[4 * w +: 4], 4'(w + 1)};
    return h;
  endfunction

  function bit [7:0] key(sf_hash_t h, int chan, int w);
    return mul(h[w], ChanFactor[chan]);
  endfunction

  // Burst bit 40b + i is lane i of beat b. Pin bit p of a device sits in beat 2w for p < 4 and
  // in beat 2w+1 for p >= 4.
  function bit [7:0] get_pins(bit [639:0] burst, int w, int dev);
    bit [7:0] pins;
    for (int p = 0; p < 4; p++) begin
      pins[p]     = burst[40 * (2 * w) + 4 * dev + p];
      pins[p + 4] = burst[40 * (2 * w + 1) + 4 * dev + p];
    end
    return pins;
  endfunction

  function void set_pins(ref bit [639:0] burst, input int w, input int dev, input bit [7:0] pins);
    for (int p = 0; p < 4; p++) begin
      burst[40 * (2 * w) + 4 * dev + p]     = pins[p];
      burst[40 * (2 * w + 1) + 4 * dev + p] = pins[p + 4];
    end
  endfunction

  // Symbol bit j of codeword w drives pin bit (j + w) mod 8
  function bit [7:0] get_symbol(bit [639:0] burst, int w, int dev);
    bit [7:0] pins;
    bit [7:0] sym;
    pins = get_pins(burst, w, dev);
    for (int j = 0; j < 8; j++) sym[j] = pins[(j + w) % 8];
    return sym;
  endfunction

  function void set_symbol(ref bit [639:0] burst, input int w, input int dev, input bit [7:0] sym);
    bit [7:0] pins;
    for (int j = 0; j < 8; j++) pins[(j + w) % 8] = sym[j];
    set_pins(burst, w, dev, pins);
  endfunction

  function sf_chan_cws_t burst_to_cws(bit [639:0] burst);
    sf_chan_cws_t cws;
    for (int w = 0; w < 8; w++)
      for (int d = 0; d < 10; d++) cws[w][d] = get_symbol(burst, w, d);
    return cws;
  endfunction

  function bit [639:0] cws_to_burst(sf_chan_cws_t cws);
    bit [639:0] burst;
    burst = '0;
    for (int w = 0; w < 8; w++)
      for (int d = 0; d < 10; d++) set_symbol(burst, w, d, cws[w][d]);
    return burst;
  endfunction

  // Line byte 64k + 8w + d is data symbol d of codeword w on channel k
  function bit [7:0] line_byte(bit [2047:0] line, int k, int w, int d);
    return line[8 * (64 * k + 8 * w + d) +: 8];
  endfunction

  // Key-free codewords of the five channels
  function void stripe_cws(bit [2047:0] line, output sf_chan_cws_t cws[5]);
    sf_cw_t message;
    sf_cw_t parity;
    for (int w = 0; w < 8; w++) begin
      parity = '0;
      for (int k = 0; k < 4; k++) begin
        message = '0;
        for (int d = 0; d < 8; d++) message[d] = line_byte(line, k, w, d);
        cws[k][w] = encode(message);
        parity ^= message;
      end
      cws[4][w] = encode(parity);
    end
  endfunction

  function void add_key(ref sf_chan_cws_t cws, input sf_hash_t h, input int chan);
    bit [7:0] k;
    for (int w = 0; w < 8; w++) begin
      k = key(h, chan, w);
      cws[w][8] ^= k;
      cws[w][9] ^= k;
    end
  endfunction

  // Stored bursts of a line, key included
  function void stripe_bursts(bit [2047:0] line, bit group, dram_addr_t addr, output bit [639:0] bursts[5]);
    sf_chan_cws_t cws[5];
    sf_hash_t     h;
    h = hash(addr);
    stripe_cws(line, cws);
    for (int c = 0; c < 5; c++) begin
      add_key(cws[c], h, c);
      bursts[c] = cws_to_burst(cws[c]);
    end
  endfunction

  function bit [2047:0] cws_to_line(sf_chan_cws_t cws[5]);
    bit [2047:0] line;
    for (int k = 0; k < 4; k++)
      for (int w = 0; w < 8; w++)
        for (int d = 0; d < 8; d++) line[8 * (64 * k + 8 * w + d) +: 8] = cws[k][w][d];
    return line;
  endfunction

  // Decode one channel's received burst with the marks of its rank
  function sf_chan_dec_t decode_burst(bit [639:0] burst, sf_hash_t h, int chan, int marks, int mark0,
                                      int mark1);
    sf_chan_dec_t result;
    sf_chan_cws_t cws;
    sf_cw_t       decoded;
    bit           ue;
    bit           corr;
    int           dev;
    cws = burst_to_cws(burst);
    add_key(cws, h, chan);
    result = '0;
    for (int w = 0; w < 8; w++) begin
      decode(cws[w], marks, mark0, mark1, decoded, ue, corr, dev);
      result.cw[w]       = ue ? cws[w] : decoded;
      result.ue[w]       = ue;
      result.corr[w]     = corr;
      result.corr_dev[w] = 4'(dev);
    end
    return result;
  endfunction

  // Checks the encoder and single-error decoder against the galois vectors
  function int self_check(string dir);
    int     fd;
    int     value;
    int     checked;
    sf_cw_t message;
    sf_cw_t expected;
    sf_cw_t received;
    sf_cw_t decoded;
    int     position;
    bit     ue;
    bit     corr;
    int     dev;

    fd = $fopen({dir, "/rs_vectors.hex"}, "r");
    if (fd == 0) sf_tb_report::fail("cannot open rs_vectors.hex");
    checked = 0;
    forever begin
      if ($fscanf(fd, "%h", value) != 1) break;
      message    = '0;
      message[0] = 8'(value);
      for (int i = 1; i < 8; i++) begin
        void'($fscanf(fd, "%h", value));
        message[i] = 8'(value);
      end
      for (int i = 0; i < 10; i++) begin
        void'($fscanf(fd, "%h", value));
        expected[i] = 8'(value);
      end
      for (int i = 0; i < 10; i++) begin
        void'($fscanf(fd, "%h", value));
        received[i] = 8'(value);
      end
      void'($fscanf(fd, "%h", position));
      if (encode(message) != expected)
        sf_tb_report::error($sformatf("reference encoder disagrees with vector %0d", checked));
      decode(received, 0, 0, 0, decoded, ue, corr, dev);
      if (ue || !corr || dev != position || decoded != expected)
        sf_tb_report::error($sformatf("reference decoder disagrees with vector %0d", checked));
      checked++;
    end
    $fclose(fd);
    if (checked == 0) sf_tb_report::fail("no RS vectors read");
    return checked;
  endfunction
endclass
