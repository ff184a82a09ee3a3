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
