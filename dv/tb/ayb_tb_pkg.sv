// Stimulus models of the top-level testbench: random source, array plant, front end.
package ayb_tb_pkg;

  localparam int NUM_ELEM = 16;
  localparam real TWO_PI = 6.283185307179586;

  // RANDOM SOURCE
  // xorshift64* so that a seed gives the same stimulus on every simulator
  class ayb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned bits32();
      longint unsigned value = next();
      return value[63:32];
    endfunction

    // integer in lo..hi
    function int range(int lo, int hi);
      longint unsigned span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance(int permille);
      return range(0, 999) < permille;
    endfunction

    function real uniform();
      longint unsigned value = next() >> 11;
      return real'(value) / 9007199254740992.0;
    endfunction

    function real gauss();
      real u1 = uniform();
      real u2 = uniform();
      if (u1 < 1e-300) u1 = 1e-300;
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction
  endclass

  // ARRAY PLANT
  // Plane waves as sums of tones. Each element sees every tone with the exact
  // phase of its true delay, so the delay holds across the whole band.
  class ayb_plant;
    localparam int MAX_TONES = 64;
    int num_tones;
    real tone_freq[MAX_TONES];  // cycles per sample
    real tone_amp[MAX_TONES];
    real tone_phase[MAX_TONES];
    real tone_delay[MAX_TONES][NUM_ELEM];  // samples
    real noise_sigma;
    ayb_rng rng;

    function new(ayb_rng source);
      rng = source;
      num_tones = 0;
      noise_sigma = 0.0;
    endfunction

    // One source from direction (u, v) on a 4x4 grid with the given element
    // spacing in samples, as tones spread over the band.
    function void add_source(real u, real v, real spacing, real amplitude, int tones, real band);
      for (int t = 0; t < tones && num_tones < MAX_TONES; t++) begin
        tone_freq[num_tones]  = band * (rng.uniform() - 0.5);
        tone_amp[num_tones]   = amplitude / $sqrt(real'(tones));
        tone_phase[num_tones] = TWO_PI * rng.uniform();
        for (int e = 0; e < NUM_ELEM; e++)
        tone_delay[num_tones][e] = spacing * (u * real'(e % 4) + v * real'(e / 4));
        num_tones++;
      end
    endfunction

    function void sample (int element, longint n, output real re, output real im);
      re = 0.0;
      im = 0.0;
      for (int t = 0; t < num_tones; t++) begin
        real angle = TWO_PI * tone_freq[t] * (real'(n) - tone_delay[t][element]) + tone_phase[t];
        re += tone_amp[t] * $cos(angle);
        im += tone_amp[t] * $sin(angle);
      end
      if (noise_sigma > 0.0) begin
        re += noise_sigma * rng.gauss();
        im += noise_sigma * rng.gauss();
      end
    endfunction
  endclass

  // FRONT-END LANES
  class ayb_frontend;
    real gain[NUM_ELEM];
    real phase[NUM_ELEM];
    int skew[NUM_ELEM];  // samples
    ayb_plant plant;

    function new(ayb_plant source);
      plant = source;
      for (int e = 0; e < NUM_ELEM; e++) begin
        gain[e]  = 1.0;
        phase[e] = 0.0;
        skew[e]  = 0;
      end
    endfunction

    function void randomize_errors(ayb_rng rng, real gain_spread, real phase_spread, int max_skew);
      for (int e = 0; e < NUM_ELEM; e++) begin
        gain[e]  = 1.0 + gain_spread * (2.0 * rng.uniform() - 1.0);
        phase[e] = phase_spread * (2.0 * rng.uniform() - 1.0);
        skew[e]  = rng.range(0, max_skew);
      end
    endfunction

    static function logic [15:0] quantize(real value);
      real rounded = (value >= 0.0) ? value + 0.5 : value - 0.5;
      if (rounded >= 32767.0) return 16'sd32767;
      if (rounded <= -32768.0) return -16'sd32768;
      return 16'(int'($rtoi(rounded)));
    endfunction

    // {Q, I} of element e at plant time n
    function logic [31:0] lane_sample(int element, longint n);
      real re, im, out_re, out_im;
      plant.sample(element, n - longint'(skew[element]), re, im);
      out_re = gain[element] * (re * $cos(phase[element]) - im * $sin(phase[element]));
      out_im = gain[element] * (re * $sin(phase[element]) + im * $cos(phase[element]));
      return {quantize(out_im), quantize(out_re)};
    endfunction
  endclass

endpackage
