// ============================================================================
// chg_tb_pkg.sv : testbench stimulus and transfer classes
// ============================================================================

package chg_tb_pkg;

  localparam int MAX_LANES = 16;
  localparam int MAX_SLOT  = 16;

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

  // ==========================================================================
  // Converter words
  // ==========================================================================

  typedef struct packed {
    logic                                 valid;
    logic [MAX_LANES-1:0]                 ovr;
    logic [MAX_LANES-1:0][MAX_SLOT-1:0]   sample;
  } adc_word_t;

  virtual class adc_source;
    int lanes;
    int width;

    function new(int lanes, int width);
      this.lanes = lanes;
      this.width = width;
    endfunction

    pure virtual function adc_word_t next();

    // garbage on an invalid word, which the block must ignore
    function adc_word_t idle_word();
      adc_word_t word;
      word.valid = 1'b0;
      word.ovr   = MAX_LANES'($urandom);
      for (int m = 0; m < MAX_LANES; m++) begin
        word.sample[m] = MAX_SLOT'($urandom);
      end
      return word;
    endfunction

    function int lowest();
      return -(1 <<< (width - 1));
    endfunction

    function int highest();
      return (1 <<< (width - 1)) - 1;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Random words in bursts
  // --------------------------------------------------------------------------

  // The knobs are redrawn once a burst, the samples with $urandom.
  class adc_random extends adc_source;
    int unsigned gap_max   = 10;
    int unsigned ovr_max   = 2;
    int unsigned full_max  = 10;
    int unsigned amp_min   = 3;
    int unsigned burst_min = 64;
    int unsigned burst_max = 768;
    int unsigned clean_pct = 30;

    rand int unsigned gap_pct;
    rand int unsigned ovr_pct;
    rand int unsigned full_pct;
    rand int unsigned amp_bits;
    rand int unsigned burst;
    rand int unsigned clean_draw;

    int unsigned left;
    int unsigned draws;

    constraint knobs_c {
      gap_pct    <= gap_max;
      ovr_pct    <= ovr_max;
      full_pct   <= full_max;
      amp_bits   >= amp_min;
      amp_bits   <= width;
      burst      >= burst_min;
      burst      <= burst_max;
      clean_draw <  100;
    }

    function new(int lanes, int width);
      super.new(lanes, width);
    endfunction

    // a stream that a qualifier accepts: no gaps, no overrange, large noise
    function void set_clean();
      gap_max   = 0;
      ovr_max   = 0;
      full_max  = 0;
      amp_min   = width - 1;
      clean_pct = 100;
      left      = 0;
    endfunction

    function void set_rough(int unsigned gaps, int unsigned ovr, int unsigned full);
      gap_max   = gaps;
      ovr_max   = ovr;
      full_max  = full;
      amp_min   = 3;
      clean_pct = 30;
      left      = 0;
    endfunction

    function void redraw();
      if (this.randomize() == 0) begin
        source_error("adc_random: knobs could not be drawn");
      end
      if (clean_draw < clean_pct) begin
        gap_pct = 0;
        ovr_pct = 0;
      end
      left = burst;
      draws++;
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

    virtual function adc_word_t next();
      adc_word_t word;
      if (left == 0) redraw();
      left--;
      if (gap_pct != 0 && $urandom_range(99) < gap_pct) return idle_word();
      word       = idle_word();
      word.valid = 1'b1;
      word.ovr   = '0;
      for (int m = 0; m < lanes; m++) begin
        word.sample[m] = MAX_SLOT'(sample());
        if (ovr_pct != 0 && $urandom_range(99) < ovr_pct) word.ovr[m] = 1'b1;
      end
      return word;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Words from a file
  // --------------------------------------------------------------------------

  // Text lane file of the converter model: a line 'chg-lanes LANES WIDTH
  // WORDS', then one valid word a line, the overrange mask in hexadecimal and
  // one signed decimal sample a lane. The words are replayed from the first
  // at the end of the file.
  class adc_file extends adc_source;
    string path;
    int    fd;
    int    count;
    int    served;

    function new(int lanes, int width, string path);
      super.new(lanes, width);
      this.path = path;
      fd = $fopen(path, "r");
      if (fd == 0) source_error($sformatf("adc_file: cannot open %s", path));
      else if (!read_header()) begin
        $fclose(fd);
        fd = 0;
      end
    endfunction

    function bit read_header();
      int file_lanes;
      int file_width;
      if ($fscanf(fd, "chg-lanes %d %d %d", file_lanes, file_width, count) != 3) begin
        source_error($sformatf("adc_file: %s is not a text lane file", path));
        return 1'b0;
      end
      if (file_lanes != lanes || file_width != width || count <= 0) begin
        source_error($sformatf("adc_file: %s holds %0d words of %0d lanes of %0d bits, the build has %0d of %0d",
                               path, count, file_lanes, file_width, lanes, width));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    virtual function adc_word_t next();
      adc_word_t word;
      int        ovr;
      int        value;
      if (fd == 0) return idle_word();
      if (served == count) begin
        void'($rewind(fd));
        void'(read_header());
        served = 0;
      end
      word       = idle_word();
      word.valid = 1'b1;
      word.ovr   = '0;
      if ($fscanf(fd, "%h", ovr) != 1) begin
        source_error($sformatf("adc_file: %s ends after %0d words", path, served));
        $fclose(fd);
        fd = 0;
        return idle_word();
      end
      word.ovr = MAX_LANES'(ovr);
      for (int m = 0; m < lanes; m++) begin
        void'($fscanf(fd, "%d", value));
        word.sample[m] = MAX_SLOT'(value);
      end
      served++;
      return word;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Directed words, then another source
  // --------------------------------------------------------------------------

  class adc_queue extends adc_source;
    adc_word_t words[$];
    adc_source after;

    function new(int lanes, int width, adc_source after = null);
      super.new(lanes, width);
      this.after = after;
    endfunction

    function void push_idle(int count);
      repeat (count) words.push_back(idle_word());
    endfunction

    function void push_samples(int values[], logic [MAX_LANES-1:0] ovr = '0);
      adc_word_t word;
      word       = idle_word();
      word.valid = 1'b1;
      word.ovr   = ovr;
      for (int m = 0; m < lanes; m++) begin
        word.sample[m] = MAX_SLOT'(values[m]);
      end
      words.push_back(word);
    endfunction

    virtual function adc_word_t next();
      if (words.size() > 0) return words.pop_front();
      if (after != null) return after.next();
      return idle_word();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Synthesized signal with lane mismatch
  // --------------------------------------------------------------------------

  localparam real TWO_PI = 6.283185307179586;

  // uniform in (0, 1]
  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  typedef real lane_values_t [MAX_LANES];

  // Input words with their ideal samples and slopes, for an offline fit
  class lane_record;
    lane_values_t code  [$];
    lane_values_t ideal [$];
    lane_values_t slope [$];

    function void add(lane_values_t taken, lane_values_t lane_ideal, lane_values_t lane_slope);
      code.push_back(taken);
      ideal.push_back(lane_ideal);
      slope.push_back(lane_slope);
    endfunction
  endclass

  // Tones, DC and noise as every lane sees them, each lane with its own
  // gain, offset (LSB) and sampling delay (full-rate periods), rounded and
  // limited to the sample width. Frequencies are in cycles per full-rate
  // sample. Delays act on the tones only, so band-limited noise is made of
  // tones.
  class adc_synth extends adc_source;
    real    freq  [$];
    real    amp   [$];
    real    phase [$];
    real    dc;
    real    noise_rms;
    real    uniform_amp;
    real    gain   [MAX_LANES];
    real    offset [MAX_LANES];
    real    skew   [MAX_LANES];
    bit     ovr_on_clip;

    // lane samples of the last word with unit gain and no offset, delay or
    // noise, and their time derivative
    real    ideal [MAX_LANES];
    real    slope [MAX_LANES];
    bit     fresh;
    longint served;
    longint clipped;
    lane_record record;

    // each tone turned by each lane's delay
    real    turn_cos [];
    real    turn_sin [];
    bit     stale;

    function new(int lanes, int width);
      super.new(lanes, width);
      clear();
    endfunction

    function void clear();
      freq.delete();
      amp.delete();
      phase.delete();
      dc          = 0.0;
      noise_rms   = 0.0;
      uniform_amp = 0.0;
      ovr_on_clip = 1'b0;
      for (int m = 0; m < MAX_LANES; m++) set_lane(m, 1.0, 0.0, 0.0);
      stale = 1'b1;
    endfunction

    function void set_lane(int lane, real lane_gain, real lane_offset, real lane_skew);
      gain[lane]   = lane_gain;
      offset[lane] = lane_offset;
      skew[lane]   = lane_skew;
      stale        = 1'b1;
    endfunction

    function void add_tone(real frequency, real amplitude, real start_phase);
      freq.push_back(frequency);
      amp.push_back(amplitude);
      phase.push_back(start_phase);
      stale = 1'b1;
    endfunction

    // distance of a tone's alias at the lane rate from DC and half the lane rate
    function real lane_alias(real frequency);
      real cycles;
      cycles = frequency * lanes;
      cycles = cycles - $floor(cycles);
      return (cycles > 0.5) ? 1.0 - cycles : cycles;
    endfunction

    // Equal tones of total power rms^2 at random frequencies in [low, high].
    // Their lane-rate aliases are kept spacing apart from each other and from
    // DC and half the lane rate, so that no tone looks coherent in a block
    // and no two tones beat slowly in the lane statistics. With a window
    // length given, each alias is put on a whole number of cycles per window,
    // so the window sums of every block are the same whatever the phase.
    function void add_band(int count, real low, real high, real rms, real spacing,
                           int window = 0);
      real frequency;
      real cycles;
      real alias_at;
      bit  fits;
      int  placed;
      int  first;
      first  = freq.size();
      placed = 0;
      for (int attempt = 0; attempt < 10000 && placed < count; attempt++) begin
        frequency = low + (high - low) * uniform();
        if (window > 0) begin
          cycles    = frequency * lanes;
          cycles    = $floor(cycles) + $floor((cycles - $floor(cycles)) * window + 0.5) / window;
          frequency = cycles / lanes;
        end
        alias_at  = lane_alias(frequency);
        fits      = alias_at >= spacing && alias_at <= 0.5 - spacing;
        for (int i = first; i < freq.size(); i++) begin
          if (alias_at - lane_alias(freq[i]) < spacing &&
              lane_alias(freq[i]) - alias_at < spacing) fits = 1'b0;
        end
        if (fits) begin
          add_tone(frequency, rms * $sqrt(2.0 / count), TWO_PI * uniform());
          placed++;
        end
      end
      if (placed < count) source_error($sformatf("adc_synth: placed %0d of %0d tones", placed,
                                                 count));
    endfunction

    function void retune();
      int index;
      turn_cos = new[freq.size() * MAX_LANES];
      turn_sin = new[freq.size() * MAX_LANES];
      foreach (freq[i]) begin
        for (int m = 0; m < MAX_LANES; m++) begin
          index           = i * MAX_LANES + m;
          turn_cos[index] = $cos(TWO_PI * freq[i] * skew[m]);
          turn_sin[index] = $sin(TWO_PI * freq[i] * skew[m]);
        end
      end
      stale = 1'b0;
    endfunction

    virtual function adc_word_t next();
      adc_word_t word;
      real       time_at;
      real       angle;
      real       s;
      real       c;
      real       value;
      longint    code;
      int        index;
      lane_values_t taken;
      if (stale) retune();
      word       = idle_word();
      word.valid = 1'b1;
      word.ovr   = '0;
      for (int m = 0; m < lanes; m++) begin
        time_at  = real'(served * lanes + m);
        ideal[m] = dc;
        slope[m] = 0.0;
        value    = dc;
        foreach (freq[i]) begin
          angle     = TWO_PI * freq[i] * time_at + phase[i];
          s         = $sin(angle);
          c         = $cos(angle);
          index     = i * MAX_LANES + m;
          ideal[m] += amp[i] * s;
          slope[m] += amp[i] * TWO_PI * freq[i] * c;
          value    += amp[i] * (s * turn_cos[index] + c * turn_sin[index]);
        end
        if (noise_rms != 0.0) value += noise_rms * gauss();
        if (uniform_amp != 0.0) value += uniform_amp * (2.0 * uniform() - 1.0);
        value = gain[m] * value + offset[m];

        code = longint'($floor(value + 0.5));
        if (code > highest() || code < lowest()) begin
          code = (code > highest()) ? highest() : lowest();
          clipped++;
          if (ovr_on_clip) word.ovr[m] = 1'b1;
        end
        word.sample[m] = MAX_SLOT'(code);
        taken[m]       = real'(code);
      end
      if (record != null) record.add(taken, ideal, slope);
      served++;
      fresh = 1'b1;
      return word;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Lane fit against the ideal samples
  // --------------------------------------------------------------------------

  // Each output lane is fitted to y = a*x + b*x' + c over the ideal samples x
  // and their derivative x'. The spread of a, b and c across the lanes is the
  // interleaving error: gain, delay and offset mismatch left in the output.
  class lane_fit;
    int     lanes;
    longint count [MAX_LANES];
    real    sum_x  [MAX_LANES];
    real    sum_d  [MAX_LANES];
    real    sum_y  [MAX_LANES];
    real    sum_xx [MAX_LANES];
    real    sum_xd [MAX_LANES];
    real    sum_dd [MAX_LANES];
    real    sum_yx [MAX_LANES];
    real    sum_yd [MAX_LANES];
    real    a [MAX_LANES];
    real    b [MAX_LANES];
    real    c [MAX_LANES];
    real    power_x;
    real    power_d;
    real    cross_xd;

    function new(int lanes);
      this.lanes = lanes;
      clear();
    endfunction

    function void clear();
      for (int m = 0; m < MAX_LANES; m++) begin
        count[m]  = 0;
        sum_x[m]  = 0.0;
        sum_d[m]  = 0.0;
        sum_y[m]  = 0.0;
        sum_xx[m] = 0.0;
        sum_xd[m] = 0.0;
        sum_dd[m] = 0.0;
        sum_yx[m] = 0.0;
        sum_yd[m] = 0.0;
      end
    endfunction

    function void add(int lane, real y, real x, real d);
      count[lane]++;
      sum_x[lane]  += x;
      sum_d[lane]  += d;
      sum_y[lane]  += y;
      sum_xx[lane] += x * x;
      sum_xd[lane] += x * d;
      sum_dd[lane] += d * d;
      sum_yx[lane] += y * x;
      sum_yd[lane] += y * d;
    endfunction

    function longint samples();
      longint total;
      total = 0;
      for (int m = 0; m < lanes; m++) total += count[m];
      return total;
    endfunction

    // least squares on the centered sums, by Cramer's rule
    function void fit_lanes();
      real n;
      real xx;
      real xd;
      real dd;
      real yx;
      real yd;
      real det;
      power_x  = 0.0;
      power_d  = 0.0;
      cross_xd = 0.0;
      for (int m = 0; m < lanes; m++) begin
        n   = (count[m] > 0) ? real'(count[m]) : 1.0;
        xx  = sum_xx[m] - sum_x[m] * sum_x[m] / n;
        xd  = sum_xd[m] - sum_x[m] * sum_d[m] / n;
        dd  = sum_dd[m] - sum_d[m] * sum_d[m] / n;
        yx  = sum_yx[m] - sum_y[m] * sum_x[m] / n;
        yd  = sum_yd[m] - sum_y[m] * sum_d[m] / n;
        det = xx * dd - xd * xd;
        if (det == 0.0) det = 1.0;
        a[m] = (yx * dd - yd * xd) / det;
        b[m] = (xx * yd - xd * yx) / det;
        c[m] = (sum_y[m] - a[m] * sum_x[m] - b[m] * sum_d[m]) / n;
        power_x  += xx / n / lanes;
        power_d  += dd / n / lanes;
        cross_xd += xd / n / lanes;
      end
    endfunction

    function real mean_of(real values [MAX_LANES]);
      real total;
      total = 0.0;
      for (int m = 0; m < lanes; m++) total += values[m];
      return total / lanes;
    endfunction

    // mean square of the lane-dependent part of the output, in LSB^2
    function real error_power();
      real mean_a;
      real mean_b;
      real mean_c;
      real da;
      real db;
      real total;
      fit_lanes();
      mean_a = mean_of(a);
      mean_b = mean_of(b);
      mean_c = mean_of(c);
      total  = 0.0;
      for (int m = 0; m < lanes; m++) begin
        da     = a[m] - mean_a;
        db     = b[m] - mean_b;
        total += da * da * power_x + 2.0 * da * db * cross_xd + db * db * power_d +
                 (c[m] - mean_c) * (c[m] - mean_c);
      end
      return total / lanes;
    endfunction

    function string image();
      string text;
      text = "";
      for (int m = 0; m < lanes; m++) begin
        text = {text, $sformatf(" lane %0d gain %.4f%% delay %.4f offset %.3f;", m,
                                100.0 * (a[m] - 1.0), b[m] / a[m], c[m])};
      end
      return text;
    endfunction
  endclass

  typedef class bank_fit;

  // full-rate signal of the front end
  localparam int FRONT_NOISE = 0;
  localparam int FRONT_TONE  = 1;
  localparam int FRONT_BAND  = 2;

  // --------------------------------------------------------------------------
  // Colored noise through a three-tap front end per lane
  // --------------------------------------------------------------------------

  // Full-rate first-order autoregressive noise u (or a tone, or filtered
  // white noise), and for lane m the sample
  // (1 + gain) u[t] + skew_tap (u[t+1] - u[t-1]) + band_tap (u[t+1] + u[t-1])
  // + offset, rounded and limited. The front end has the structure of the
  // lane filter, so the least-squares bank undoes it exactly to first order.
  // The source keeps one sample of the next word, which lane LANES-1 needs.
  class adc_front_end extends adc_source;
    real    pole;
    real    rms;
    int     kind;
    real    tone_freq;
    real    tone_amp;
    real    tone_phase;
    real    band_taps [$];
    real    band_line [$];
    real    band_drive;
    longint sample_index;
    real    gain     [MAX_LANES];
    real    offset   [MAX_LANES];
    real    skew_tap [MAX_LANES];
    real    band_tap [MAX_LANES];
    real    ideal    [MAX_LANES];
    longint served;
    longint clipped;
    bank_fit fit;

    // u[t-1] to u[t+LANES] of the word being formed
    real    window [MAX_LANES + 2];
    real    state;
    real    drive;

    function new(int lanes, int width, real pole, real rms);
      super.new(lanes, width);
      this.pole  = pole;
      this.rms   = rms;
      this.drive = rms * $sqrt(1.0 - pole * pole);
      for (int m = 0; m < MAX_LANES; m++) set_lane(m, 0.0, 0.0, 0.0, 0.0);
      state = rms * gauss();
      for (int i = 0; i < lanes + 2; i++) window[i] = advance();
    endfunction

    function void set_lane(int lane, real lane_gain, real lane_offset, real lane_skew,
                           real lane_band);
      gain[lane]     = lane_gain;
      offset[lane]   = lane_offset;
      skew_tap[lane] = lane_skew;
      band_tap[lane] = lane_band;
    endfunction

    // Switching the kind takes effect from the next word formed, so one
    // word holds samples of both signals.
    function void set_tone(real frequency, real amplitude);
      kind       = FRONT_TONE;
      tone_freq  = frequency;
      tone_amp   = amplitude;
      tone_phase = TWO_PI * uniform();
    endfunction

    // white noise through a Hann-windowed sinc filter passing low to high
    function void set_band(real low, real high, real band_rms, int taps = 63);
      real centre;
      real arg;
      real weight;
      real power;
      band_taps.delete();
      band_line.delete();
      centre = (taps - 1) / 2.0;
      power  = 0.0;
      for (int i = 0; i < taps; i++) begin
        arg    = real'(i) - centre;
        weight = (arg == 0.0) ? 2.0 * (high - low) :
                 ($sin(TWO_PI * high * arg) - $sin(TWO_PI * low * arg)) / (3.141592653589793 * arg);
        weight = weight * (0.5 - 0.5 * $cos(TWO_PI * (i + 1) / (taps + 1)));
        band_taps.push_back(weight);
        band_line.push_back(gauss());
        power += weight * weight;
      end
      band_drive = band_rms / $sqrt(power);
      kind       = FRONT_BAND;
    endfunction

    function real advance();
      real value;
      sample_index++;
      case (kind)
        FRONT_TONE: return tone_amp * $sin(TWO_PI * tone_freq * real'(sample_index) + tone_phase);
        FRONT_BAND: begin
          void'(band_line.pop_front());
          band_line.push_back(gauss());
          value = 0.0;
          foreach (band_taps[i]) value += band_taps[i] * band_line[i];
          return band_drive * value;
        end
        default: begin
          state = pole * state + drive * gauss();
          return state;
        end
      endcase
    endfunction

    virtual function adc_word_t next();
      adc_word_t word;
      real       value;
      real       taken [MAX_LANES];
      longint    code;
      if (served > 0) begin
        window[0] = window[lanes];
        window[1] = window[lanes + 1];
        for (int i = 2; i < lanes + 2; i++) window[i] = advance();
      end
      word       = idle_word();
      word.valid = 1'b1;
      word.ovr   = '0;
      for (int m = 0; m < lanes; m++) begin
        ideal[m] = window[m + 1];
        value    = (1.0 + gain[m]) * window[m + 1] + skew_tap[m] * (window[m + 2] - window[m]) +
                   band_tap[m] * (window[m + 2] + window[m]) + offset[m];
        code     = longint'($floor(value + 0.5));
        if (code > highest() || code < lowest()) begin
          code = (code > highest()) ? highest() : lowest();
          clipped++;
        end
        word.sample[m] = MAX_SLOT'(code);
        taken[m]       = real'(code);
      end
      if (fit != null) fit.add(taken, ideal);
      served++;
      return word;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Least-squares bank of a lane stream
  // --------------------------------------------------------------------------

  // Per lane, the normal equations of the fit of x + g x + s (x_n - x_p)
  // + b (x_n + x_p) - k to the ideal sample, over consecutive valid words.
  // The solution is in units of one (g, s, b) and of one output LSB (k).
  class bank_fit;
    int     lanes;
    longint words;
    real    gram  [MAX_LANES][4][4];
    real    target_sum [MAX_LANES][4];
    real    solution [MAX_LANES][4];

    // the word held back until its successor is known, and the one before it
    bit     held;
    bit     have_last;
    real    held_x     [MAX_LANES];
    real    held_ideal [MAX_LANES];
    real    last_x;

    function new(int lanes);
      this.lanes = lanes;
      clear();
    endfunction

    function void clear();
      for (int m = 0; m < MAX_LANES; m++) begin
        for (int i = 0; i < 4; i++) begin
          target_sum[m][i] = 0.0;
          for (int j = 0; j < 4; j++) gram[m][i][j] = 0.0;
        end
      end
      words = 0;
      restart();
    endfunction

    // after a gap the neighbors of the next word are unknown
    function void restart();
      held      = 1'b0;
      have_last = 1'b0;
    endfunction

    // the next word of the stream, with the ideal samples of its lanes
    function void add(real x [MAX_LANES], real ideal [MAX_LANES]);
      real previous;
      real following;
      real column [4];
      if (held && have_last) begin
        for (int m = 0; m < lanes; m++) begin
          previous  = (m == 0) ? last_x : held_x[m - 1];
          following = (m == lanes - 1) ? x[0] : held_x[m + 1];
          column[0] = held_x[m];
          column[1] = following - previous;
          column[2] = following + previous;
          column[3] = -1.0;
          for (int i = 0; i < 4; i++) begin
            target_sum[m][i] += column[i] * (held_ideal[m] - held_x[m]);
            for (int j = 0; j < 4; j++) gram[m][i][j] += column[i] * column[j];
          end
        end
        words++;
      end
      if (held) begin
        last_x    = held_x[lanes - 1];
        have_last = 1'b1;
      end
      held_x     = x;
      held_ideal = ideal;
      held       = 1'b1;
    endfunction

    function real magnitude(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    // Gaussian elimination with partial pivoting, per lane
    function bit solve_lanes();
      real a [4][5];
      real factor;
      real swap;
      int  pivot;
      for (int m = 0; m < lanes; m++) begin
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) a[i][j] = gram[m][i][j];
          a[i][4] = target_sum[m][i];
        end
        for (int c = 0; c < 4; c++) begin
          pivot = c;
          for (int r = c + 1; r < 4; r++) if (magnitude(a[r][c]) > magnitude(a[pivot][c])) pivot = r;
          if (a[pivot][c] == 0.0) return 1'b0;
          for (int j = 0; j < 5; j++) begin
            swap        = a[c][j];
            a[c][j]     = a[pivot][j];
            a[pivot][j] = swap;
          end
          for (int r = 0; r < 4; r++) begin
            if (r == c) continue;
            factor = a[r][c] / a[c][c];
            for (int j = c; j < 5; j++) a[r][j] -= factor * a[c][j];
          end
        end
        for (int i = 0; i < 4; i++) solution[m][i] = a[i][4] / a[i][i];
      end
      return 1'b1;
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

    // response
    bit [31:0]   rdata;
    bit          slverr;
    longint      end_edge;

    function new(bit write = 1'b0, bit [11:0] addr = '0, bit [31:0] wdata = '0,
                 bit [3:0] strb = 4'hf, int unsigned idle = 0);
      this.write = write;
      this.addr  = addr;
      this.wdata = wdata;
      this.strb  = write ? strb : 4'h0;
      this.prot  = 3'($urandom);
      this.idle  = idle;
    endfunction

    // edge at whose end the slave acted
    function longint act_edge();
      return end_edge - 1;
    endfunction

    function string image();
      if (write) return $sformatf("write 0x%03h <= 0x%08h strb %b", addr, wdata, strb);
      return $sformatf("read 0x%03h", addr);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Mix of the random traffic, redrawn once a burst
  // --------------------------------------------------------------------------

  class apb_mix;
    rand int unsigned read_weight;
    rand int unsigned setting_weight;
    rand int unsigned shadow_weight;
    rand int unsigned clamp_weight;
    rand int unsigned control_weight;
    rand int unsigned error_weight;
    rand int unsigned idle_max;
    rand int unsigned burst;

    constraint mix_c {
      read_weight    inside {[10:60]};
      setting_weight inside {[0:15]};
      shadow_weight  inside {[0:25]};
      clamp_weight   inside {[0:8]};
      control_weight inside {[1:10]};
      error_weight   inside {[0:10]};
      idle_max       inside {[0:12]};
      burst          inside {[8:64]};
    }

    function int unsigned total();
      return read_weight + setting_weight + shadow_weight + clamp_weight + control_weight +
             error_weight;
    endfunction
  endclass

endpackage
