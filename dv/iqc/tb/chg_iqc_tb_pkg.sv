// ============================================================================
// chg_iqc_tb_pkg.sv : I/Q corrector stimulus, front end and transfers
// ============================================================================

package chg_iqc_tb_pkg;

  localparam int  MAX_SAMPLES = 8;
  localparam real PI          = 3.14159265358979323846;

  // faults of the stimulus sources, counted against the test
  int unsigned source_errors;

  function automatic void source_error(string message);
    source_errors++;
    $error("%s", message);
  endfunction

  // ==========================================================================
  // Seeds
  // ==========================================================================

  // FNV-1a of the seed name
  function automatic int unsigned seed_of(string word);
    int unsigned hash;
    hash = 32'h811c_9dc5;
    for (int i = 0; i < word.len(); i++) begin
      hash = hash ^ {24'h0, word[i]};
      hash = hash * 32'h0100_0193;
    end
    return hash;
  endfunction

  // The front end draws from its own generator, so its signal does not
  // change when a test makes more or fewer draws of its own.
  class iqc_rng;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next64());
    endfunction

    // xorshift64*
    function bit [63:0] next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // uniform on (0, 1]
    function real uniform();
      bit [63:0] bits;
      bits = next64();
      return (real'(bits[63:11]) + 1.0) / 9007199254740992.0;
    endfunction

    function real gaussian();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
    endfunction
  endclass

  // ==========================================================================
  // Complex numbers
  // ==========================================================================

  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t cplx(real re, real im);
    cplx_t value;
    value.re = re;
    value.im = im;
    return value;
  endfunction

  function automatic cplx_t c_add(cplx_t a, cplx_t b);
    return cplx(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cplx_t c_mul(cplx_t a, cplx_t b);
    return cplx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cplx_t c_conj(cplx_t a);
    return cplx(a.re, -a.im);
  endfunction

  function automatic cplx_t c_scale(cplx_t a, real k);
    return cplx(a.re * k, a.im * k);
  endfunction

  function automatic cplx_t c_expj(real angle);
    return cplx($cos(angle), $sin(angle));
  endfunction

  function automatic real c_abs2(cplx_t a);
    return a.re * a.re + a.im * a.im;
  endfunction

  function automatic real db10(real ratio);
    if (ratio <= 1.0e-30) return -300.0;
    return 10.0 * $log10(ratio);
  endfunction

  // DTFT of a short complex filter at f cycles per sample
  function automatic cplx_t dtft(cplx_t taps[$], real f);
    cplx_t sum;
    sum = cplx(0.0, 0.0);
    foreach (taps[k]) sum = c_add(sum, c_mul(taps[k], c_expj(-2.0 * PI * f * real'(k))));
    return sum;
  endfunction

  // in-place radix-2 transform, length a power of two
  function automatic void fft(ref real re[], ref real im[]);
    int    size;
    int    j;
    int    half;
    real   angle;
    cplx_t w;
    cplx_t step;
    cplx_t upper;
    cplx_t lower;
    cplx_t product;
    real   swap;
    size = re.size();
    j    = 0;
    for (int i = 0; i < size - 1; i++) begin
      if (i < j) begin
        swap  = re[i];
        re[i] = re[j];
        re[j] = swap;
        swap  = im[i];
        im[i] = im[j];
        im[j] = swap;
      end
      half = size / 2;
      while (half >= 1 && (j & half) != 0) begin
        j    = j ^ half;
        half = half / 2;
      end
      j = j | half;
    end
    for (int span = 2; span <= size; span *= 2) begin
      angle = -2.0 * PI / real'(span);
      step  = c_expj(angle);
      for (int start = 0; start < size; start += span) begin
        w = cplx(1.0, 0.0);
        for (int k = 0; k < span / 2; k++) begin
          upper   = cplx(re[start + k], im[start + k]);
          lower   = cplx(re[start + k + span / 2], im[start + k + span / 2]);
          product = c_mul(w, lower);
          re[start + k]            = upper.re + product.re;
          im[start + k]            = upper.im + product.im;
          re[start + k + span / 2] = upper.re - product.re;
          im[start + k + span / 2] = upper.im - product.im;
          w = c_mul(w, step);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Beats
  // ==========================================================================

  typedef struct {
    bit                   valid;
    bit [MAX_SAMPLES-1:0] ovr;
    int                   i [MAX_SAMPLES];
    int                   q [MAX_SAMPLES];
  } beat_t;

  virtual class beat_source;
    int samples;
    int width;

    function new(int samples, int width);
      this.samples = samples;
      this.width   = width;
    endfunction

    pure virtual function beat_t next();

    // garbage on an idle beat, which the block must ignore
    function beat_t idle_beat();
      beat_t beat;
      beat.valid = 1'b0;
      beat.ovr   = MAX_SAMPLES'($urandom);
      for (int s = 0; s < MAX_SAMPLES; s++) begin
        beat.i[s] = int'($urandom);
        beat.q[s] = int'($urandom);
      end
      return beat;
    endfunction

    function int lowest();
      return -(1 <<< (width - 1));
    endfunction

    function int highest();
      return (1 <<< (width - 1)) - 1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Random beats in bursts
  // --------------------------------------------------------------------------

  // knobs redrawn once a burst
  class random_source extends beat_source;
    int unsigned idle_max  = 30;
    int unsigned ovr_max   = 3;
    int unsigned full_max  = 10;
    int unsigned burst_min = 16;
    int unsigned burst_max = 600;

    int unsigned idle_pct;
    int unsigned ovr_pct;
    int unsigned full_pct;
    int unsigned amp_bits;
    int unsigned left;

    function new(int samples, int width);
      super.new(samples, width);
    endfunction

    function void redraw();
      idle_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(idle_max);
      ovr_pct  = ($urandom_range(2) == 0) ? 0 : $urandom_range(ovr_max);
      full_pct = ($urandom_range(2) == 0) ? 0 : $urandom_range(full_max);
      amp_bits = $urandom_range(width, 1);
      left     = $urandom_range(burst_max, burst_min);
    endfunction

    function int sample();
      if (full_pct != 0 && $urandom_range(99) < full_pct) begin
        case ($urandom_range(3))
          0:       return lowest();
          1:       return highest();
          2:       return lowest() + 1;
          default: return highest() - 1;
        endcase
      end
      return int'($urandom_range((1 << amp_bits) - 1)) - (1 << (amp_bits - 1));
    endfunction

    virtual function beat_t next();
      beat_t beat;
      if (left == 0) redraw();
      left--;
      beat = idle_beat();
      if (idle_pct != 0 && $urandom_range(99) < idle_pct) return beat;
      beat.valid = 1'b1;
      beat.ovr   = '0;
      for (int s = 0; s < samples; s++) begin
        // garbage above the sample bits
        beat.i[s] = (int'($urandom) << width) | (sample() & ((1 << width) - 1));
        beat.q[s] = (int'($urandom) << width) | (sample() & ((1 << width) - 1));
        if (ovr_pct != 0 && $urandom_range(99) < ovr_pct) beat.ovr[s] = 1'b1;
      end
      return beat;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Beats of a text file
  // --------------------------------------------------------------------------

  // valid flag, overrange mask in hexadecimal, I and Q of each sample
  class file_source extends beat_source;
    string path;
    int    fd;
    bit    done;
    int    lines;

    function new(int samples, int width, string path);
      super.new(samples, width);
      this.path = path;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        source_error($sformatf("file_source: cannot open %s", path));
        done = 1'b1;
      end
    endfunction

    virtual function beat_t next();
      beat_t beat;
      string line;
      int    valid;
      int    ovr;
      int    count;
      int    offset;
      int    value;
      beat = idle_beat();
      if (done) return beat;
      line = "";
      while (line.len() == 0 || line[0] == "#") begin
        if ($feof(fd) || $fgets(line, fd) == 0) begin
          done = 1'b1;
          $fclose(fd);
          return beat;
        end
        while (line.len() > 0 && (line[line.len() - 1] == 8'd10 || line[line.len() - 1] == 8'd13))
          line = line.substr(0, line.len() - 2);
      end
      count = $sscanf(line, "%d %h", valid, ovr);
      if (count != 2) begin
        source_error($sformatf("file_source: malformed line '%s' in %s", line, path));
        return beat;
      end
      lines++;
      beat.valid = valid != 0;
      beat.ovr   = MAX_SAMPLES'(ovr);
      offset     = 0;
      // samples after the two flags
      for (int field = 0; field < 2; field++) offset = skip_field(line, offset);
      for (int s = 0; s < samples; s++) begin
        offset = read_int(line, offset, value);
        beat.i[s] = value;
        offset = read_int(line, offset, value);
        beat.q[s] = value;
      end
      if (!beat.valid) beat.ovr = '0;
      return beat;
    endfunction

    function int skip_field(string line, int offset);
      while (offset < line.len() && (line[offset] == " " || line[offset] == "\t")) offset++;
      while (offset < line.len() && line[offset] != " " && line[offset] != "\t") offset++;
      return offset;
    endfunction

    function int read_int(string line, int offset, output int value);
      int start;
      start = offset;
      while (start < line.len() && (line[start] == " " || line[start] == "\t")) start++;
      offset = skip_field(line, start);
      if (start >= line.len()) begin
        source_error($sformatf("file_source: too few samples in line '%s'", line));
        value = 0;
        return offset;
      end
      // atoi takes no sign, so the token is scanned as a signed decimal
      if ($sscanf(line.substr(start, offset - 1), "%d", value) != 1) begin
        source_error($sformatf("file_source: bad sample in line '%s'", line));
        value = 0;
      end
      return offset;
    endfunction
  endclass

  // ==========================================================================
  // Receiver front end in real arithmetic
  // ==========================================================================

  class front_end;
    localparam int NOISE_TAPS = 63;

    int     width;
    real    full_scale;
    iqc_rng rng;

    // wanted signal, in full scale
    real    tone_freq  [$];
    real    tone_amp   [$];
    real    tone_phase [$];
    real    noise_rms;
    real    dc_re;
    real    dc_im;
    bit     real_valued;
    real    drive;

    // branches, offsets in output LSB
    real    gain_err;
    real    phase_err;
    real    h_i [$];
    real    h_q [$];
    real    off_i;
    real    off_q;

    // state
    longint index;
    cplx_t  band_taps [$];
    real    white_re  [NOISE_TAPS];
    real    white_im  [NOISE_TAPS];
    int     white_pos;
    real    u_i       [$];
    real    u_q       [$];
    longint clipped;

    function new(int width, int unsigned seed);
      this.width = width;
      full_scale = real'(1 << (width - 1));
      rng        = new(seed);
      noise_rms  = 0.0;
      dc_re      = 0.0;
      dc_im      = 0.0;
      drive      = 1.0;
      gain_err   = 0.0;
      phase_err  = 0.0;
      h_i        = '{1.0};
      h_q        = '{1.0};
      off_i      = 0.0;
      off_q      = 0.0;
      for (int k = 0; k < NOISE_TAPS; k++) begin
        white_re[k] = 0.0;
        white_im[k] = 0.0;
      end
    endfunction

    function void add_tone(real freq, real amp);
      tone_freq.push_back(freq);
      tone_amp.push_back(amp);
      tone_phase.push_back(2.0 * PI * rng.uniform());
    endfunction

    function void clear_signal();
      tone_freq.delete();
      tone_amp.delete();
      tone_phase.delete();
      noise_rms   = 0.0;
      dc_re       = 0.0;
      dc_im       = 0.0;
      real_valued = 1'b0;
    endfunction

    // Hamming-windowed sinc moved to the band centre
    function void set_noise(real lo, real hi, real rms);
      real centre;
      real half_width;
      real energy;
      real x;
      real lowpass;
      real window;
      int  middle;
      band_taps.delete();
      centre     = (lo + hi) / 2.0;
      half_width = (hi - lo) / 2.0;
      middle     = (NOISE_TAPS - 1) / 2;
      energy     = 0.0;
      for (int k = 0; k < NOISE_TAPS; k++) begin
        x       = real'(k - middle);
        lowpass = (k == middle) ? 2.0 * half_width : $sin(2.0 * PI * half_width * x) / (PI * x);
        window  = 0.54 - 0.46 * $cos(2.0 * PI * real'(k) / real'(NOISE_TAPS - 1));
        band_taps.push_back(c_scale(c_expj(2.0 * PI * centre * x), lowpass * window));
        energy += lowpass * lowpass * window * window;
      end
      // unit power in each part of the white input
      foreach (band_taps[k]) band_taps[k] = c_scale(band_taps[k], rms / $sqrt(2.0 * energy));
      noise_rms = rms;
    endfunction

    function void set_branches(real gain_err, real phase_deg, real h_i[$], real h_q[$],
                               real off_i, real off_q);
      this.gain_err  = gain_err;
      this.phase_err = phase_deg * PI / 180.0;
      this.h_i       = h_i;
      this.h_q       = h_q;
      this.off_i     = off_i;
      this.off_q     = off_q;
    endfunction

    function cplx_t wanted();
      cplx_t x;
      cplx_t sum;
      x = cplx(dc_re, dc_im);
      foreach (tone_freq[t]) begin
        x = c_add(x, c_scale(c_expj(2.0 * PI * tone_freq[t] * real'(index) + tone_phase[t]),
                             tone_amp[t]));
      end
      if (noise_rms > 0.0) begin
        white_pos           = (white_pos + 1) % NOISE_TAPS;
        white_re[white_pos] = rng.gaussian();
        white_im[white_pos] = rng.gaussian();
        sum = cplx(0.0, 0.0);
        for (int k = 0; k < NOISE_TAPS; k++) begin
          sum = c_add(sum, c_mul(band_taps[k],
                                 cplx(white_re[(white_pos - k + NOISE_TAPS) % NOISE_TAPS],
                                      white_im[(white_pos - k + NOISE_TAPS) % NOISE_TAPS])));
        end
        x = c_add(x, sum);
      end
      if (real_valued) x.im = 0.0;
      return c_scale(x, drive);
    endfunction

    function int quantize(real value, ref bit ovr);
      real rounded;
      rounded = $floor(value + 0.5);
      if (rounded > full_scale - 1.0) begin
        ovr = 1'b1;
        return int'(full_scale) - 1;
      end
      if (rounded < -full_scale) begin
        ovr = 1'b1;
        return -int'(full_scale);
      end
      return int'(rounded);
    endfunction

    function void next(output int i, output int q, output bit ovr);
      cplx_t x;
      real   y_i;
      real   y_q;
      x = wanted();
      index++;
      u_i.push_front((1.0 + gain_err) * x.re);
      u_q.push_front((1.0 - gain_err) * (x.im * $cos(phase_err) - x.re * $sin(phase_err)));
      while (u_i.size() > h_i.size()) void'(u_i.pop_back());
      while (u_q.size() > h_q.size()) void'(u_q.pop_back());
      y_i = 0.0;
      y_q = 0.0;
      foreach (u_i[k]) y_i += h_i[k] * u_i[k];
      foreach (u_q[k]) y_q += h_q[k] * u_q[k];
      ovr = 1'b0;
      i   = quantize(y_i * full_scale + off_i, ovr);
      q   = quantize(y_q * full_scale + off_q, ovr);
      if (ovr) clipped++;
    endfunction

    // --------------------------------------------------------------------------
    // Image of a correction
    // --------------------------------------------------------------------------

    // y = a * x + b * conj(x), both short complex filters
    function void responses(output cplx_t a[$], output cplx_t b[$]);
      int    length;
      real   hi;
      real   hq;
      cplx_t q_minus;
      cplx_t q_plus;
      length = (h_i.size() > h_q.size()) ? h_i.size() : h_q.size();
      a.delete();
      b.delete();
      for (int k = 0; k < length; k++) begin
        hi      = (k < h_i.size()) ? h_i[k] * (1.0 + gain_err) : 0.0;
        hq      = (k < h_q.size()) ? h_q[k] * (1.0 - gain_err) : 0.0;
        q_minus = c_scale(c_expj(-phase_err), hq);
        q_plus  = c_scale(c_expj(phase_err), hq);
        a.push_back(cplx((hi + q_minus.re) / 2.0, q_minus.im / 2.0));
        b.push_back(cplx((hi - q_plus.re) / 2.0, -q_plus.im / 2.0));
      end
    endfunction

    // image against wanted power of a tone at f after the taps w, in dB
    function real image_db(real f, cplx_t w[$]);
      cplx_t a[$];
      cplx_t b[$];
      cplx_t wanted_gain;
      cplx_t image_gain;
      responses(a, b);
      wanted_gain = c_add(dtft(a, f), c_mul(dtft(w, f), c_conj(dtft(b, -f))));
      image_gain  = c_add(dtft(b, -f), c_mul(dtft(w, -f), c_conj(dtft(a, f))));
      return db10(c_abs2(image_gain) / c_abs2(wanted_gain));
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Beats of the front end
  // --------------------------------------------------------------------------

  class front_source extends beat_source;
    front_end    front;
    int unsigned idle_pct;
    bit          ovr_from_clip;

    function new(int samples, int width, front_end front);
      super.new(samples, width);
      this.front       = front;
      ovr_from_clip = 1'b1;
    endfunction

    virtual function beat_t next();
      beat_t beat;
      bit    ovr;
      beat = idle_beat();
      if (idle_pct != 0 && $urandom_range(99) < idle_pct) return beat;
      beat.valid = 1'b1;
      beat.ovr   = '0;
      for (int s = 0; s < samples; s++) begin
        front.next(beat.i[s], beat.q[s], ovr);
        if (ovr_from_clip) beat.ovr[s] = ovr;
      end
      return beat;
    endfunction
  endclass

  // ==========================================================================
  // APB transfers
  // ==========================================================================

  class apb_txn;
    bit          write;
    bit [11:0]   addr;
    bit [31:0]   wdata;
    bit [3:0]    strb;
    bit [2:0]    prot;
    int unsigned idle;
    bit [31:0]   rdata;
    bit          slverr;
    longint      end_cycle;

    function new(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, int unsigned idle);
      this.write = write;
      this.addr  = addr;
      this.wdata = wdata;
      this.strb  = strb;
      this.idle  = idle;
      this.prot  = 3'($urandom);
    endfunction

    function string image();
      if (write) return $sformatf("write 0x%03h <= 0x%08h strb %b", addr, wdata, strb);
      return $sformatf("read 0x%03h", addr);
    endfunction
  endclass

endpackage
