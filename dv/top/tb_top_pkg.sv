// Models of the world around the receiver: orbit, channel, ephemeris fit and helpers.
package tb_top_pkg;

  // CONSTANTS
  localparam real PI = 3.14159265358979323846;
  localparam real LIGHT_SPEED = 299792458.0;  // m/s
  localparam real EARTH_RADIUS = 6371.0e3;  // m
  localparam real EARTH_MU = 3.986004418e14;  // m^3/s^2
  localparam real SAMPLE_RATE = 400.0e6;
  localparam real FULL_SCALE = 32767.0;
  localparam real T_ONE = 65536.0;  // one sample period in T units
  localparam longint FRAME_SAMPLES = 589824;
  localparam longint SYMBOL_SAMPLES = 4608;
  localparam real TAU_UNIT = 16777216.0;  // ephemeris polynomial variable, samples

  // HELPERS
  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && (text[first] == " " || text[first] == "\t" ||
                             text[first] == "\n" || text[first] == 8'd13))
    first++;
    while (last >= first && (text[last] == " " || text[last] == "\t" ||
                             text[last] == "\n" || text[last] == 8'd13))
    last--;
    if (first > last) return "";
    return text.substr(first, last);
  endfunction

  // Comma- or space-separated items
  function automatic void split_list(string text, ref string items[$]);
    string item = "";
    items.delete();
    for (int k = 0; k < text.len(); k++) begin
      if (text[k] == "," || text[k] == " " || text[k] == "\t") begin
        if (item.len() > 0) items.push_back(item);
        item = "";
      end else begin
        item = {item, string'(text[k])};
      end
    end
    if (item.len() > 0) items.push_back(item);
  endfunction

  // Fields of an item such as 20:-6:45
  function automatic void split_fields(string text, ref real fields[$]);
    int  start = 0;
    real value;
    fields.delete();
    for (int k = 0; k <= text.len(); k++) begin
      if (k == text.len() || text[k] == ":") begin
        void'($sscanf(text.substr(start, k - 1), "%f", value));
        fields.push_back(value);
        start = k + 1;
      end
    end
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real max_real(real a, real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real to_real(string text);
    real value = 0.0;
    void'($sscanf(text, "%f", value));
    return value;
  endfunction

  function automatic longint to_long(string text);
    longint value = 0;
    void'($sscanf(text, "%d", value));
    return value;
  endfunction

  // Round half away from zero
  function automatic longint round_long(real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  function automatic shortint saturate16(real value);
    longint rounded = round_long(value);
    if (rounded > 32767) return 16'sd32767;
    if (rounded < -32768) return -16'sd32768;
    return shortint'(rounded);
  endfunction

  // Modulation code of the tuser field and the register
  function automatic int mod_code(string name);
    case (name)
      "qpsk":   return 0;
      "16qam":  return 1;
      "64qam":  return 2;
      "256qam": return 3;
      default:  return -1;
    endcase
  endfunction

  // Data bins of data symbol s (1..127)
  function automatic int data_bins(int symbol);
    return ((symbol - 1) % 4 == 3) ? 2934 : 2933;
  endfunction

  function automatic int beats_per_symbol(int symbol, int modulation);
    int bits = data_bins(symbol) * 2 * (modulation + 1);
    return (bits + 7) / 8;
  endfunction

  // RANDOM NUMBERS
  // xorshift64* of our own, so that a seed gives one stream in every simulator
  class tb_rng;
    local bit [63:0] state;
    local bit have_spare;
    local real spare;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h632BE59BD9B4E019;
      if (state == 0) state = 1;
      have_spare = 0;
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    // uniform on [0, 1)
    function real uniform();
      bit [63:0] word = next();
      return real'(word[63:11]) / 9007199254740992.0;
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] word = next();
      return int'(word[63:32] % limit);
    endfunction

    function real gauss();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      do u1 = uniform(); while (u1 <= 0.0);
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * PI * u2);
      have_spare = 1;
      return radius * $cos(2.0 * PI * u2);
    endfunction
  endclass

  // CASE FILE
  class tb_case;
    string values[string];

    function bit load(string path);
      int fd;
      string line;
      string key;
      int cut;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        for (int k = 0; k < line.len(); k++)
        if (line[k] == "#") begin
          line = (k == 0) ? "" : line.substr(0, k - 1);
          break;
        end
        line = trim(line);
        if (line.len() == 0) continue;
        cut = line.len();
        for (int k = 0; k < line.len(); k++)
        if (line[k] == " " || line[k] == "\t") begin
          cut = k;
          break;
        end
        key = line.substr(0, cut - 1);
        values[key] = (cut >= line.len()) ? "" : trim(line.substr(cut, line.len() - 1));
      end
      $fclose(fd);
      return 1;
    endfunction

    function string text(string key, string fallback);
      if (values.exists(key) && values[key] != "") return values[key];
      return fallback;
    endfunction

    function bit is_set(string key);
      return values.exists(key) && values[key] != "" && values[key] != "none" &&
          values[key] != "off" && values[key] != "0";
    endfunction

    // A key that holds a value, zero included
    function bit has_value(string key);
      return values.exists(key) && values[key] != "" && values[key] != "none" &&
          values[key] != "off";
    endfunction

    function real number(string key, real fallback);
      if (!is_set(key)) return (values.exists(key) && values[key] == "0") ? 0.0 : fallback;
      return to_real(values[key]);
    endfunction

    function longint whole(string key, longint fallback);
      if (!values.exists(key) || values[key] == "" || values[key] == "none") return fallback;
      return to_long(values[key]);
    endfunction

    // Entry of a per-frame list; the last entry repeats
    function string per_frame(string key, string fallback, int frame);
      string items[$];
      split_list(text(key, fallback), items);
      if (items.size() == 0) return fallback;
      return items[(frame<items.size())?frame : items.size()-1];
    endfunction
  endclass

  // ORBIT GEOMETRY
  // Circular orbit in the x-z plane over a non-rotating Earth. The terminal
  // sits cross_angle off the ground track, so 0 gives a pass through zenith.
  class tb_orbit;
    real altitude_km;
    real offset_km;
    real sat_radius;
    real angular_rate;  // rad/s
    real cross_angle;
    real term_y;
    real term_z;
    real pass_time;  // orbit time at reset release, s from closest approach

    function new(real altitude_km, real offset_km, real pass_time_s);
      this.altitude_km = altitude_km;
      this.offset_km = offset_km;
      sat_radius = EARTH_RADIUS + altitude_km * 1.0e3;
      angular_rate = $sqrt(EARTH_MU / (sat_radius * sat_radius * sat_radius));
      cross_angle = offset_km * 1.0e3 / EARTH_RADIUS;
      term_y = EARTH_RADIUS * $sin(cross_angle);
      term_z = EARTH_RADIUS * $cos(cross_angle);
      pass_time = pass_time_s;
    endfunction

    // The satellite that follows this one in the plane, spacing_deg behind it
    function tb_orbit trailing(real spacing_deg);
      tb_orbit next = new(
          altitude_km, offset_km, pass_time - spacing_deg * PI / 180.0 / angular_rate
      );
      return next;
    endfunction

    function real range_m(real orbit_time);
      real angle = angular_rate * orbit_time;
      real dx = sat_radius * $sin(angle);
      real dy = -term_y;
      real dz = sat_radius * $cos(angle) - term_z;
      return $sqrt(dx * dx + dy * dy + dz * dz);
    endfunction

    // Light time of the signal received at time t (s since reset release)
    function real delay_s(real t);
      real rx_time = pass_time + t;
      real delay = range_m(rx_time) / LIGHT_SPEED;
      repeat (4) delay = range_m(rx_time - delay) / LIGHT_SPEED;
      return delay;
    endfunction

    function real doppler_hz(real t, real carrier_hz);
      real step = 1.0e-4;
      return -carrier_hz * (delay_s(t + step) - delay_s(t - step)) / (2.0 * step);
    endfunction

    function real doppler_rate_hz_s(real t, real carrier_hz);
      real step = 1.0e-2;
      return -carrier_hz * (delay_s(
          t + step
      ) - 2.0 * delay_s(
          t
      ) + delay_s(
          t - step
      )) / (step * step);
    endfunction

    function real elevation_deg(real t);
      real angle = angular_rate * (pass_time + t);
      real dx = sat_radius * $sin(angle);
      real dy = -term_y;
      real dz = sat_radius * $cos(angle) - term_z;
      real along_up = (dy * term_y + dz * term_z) / EARTH_RADIUS;
      return $asin(along_up / $sqrt(dx * dx + dy * dy + dz * dz)) * 180.0 / PI;
    endfunction
  endclass

  // PROPAGATION LINK
  // One satellite and beam as the terminal sees it: orbit, TX epoch and
  // multipath. A switch in the channel starts a new link at a cycle.
  class tb_link;
    tb_orbit orbit;
    real tx_epoch;
    real tap_delay[$];
    real tap_re[$];
    real tap_im[$];
    real centroid;
    real first_path;  // arrival reference, from the noiseless profile
    real early;  // first tap delay minus the first path
    real late;  // last tap delay minus the first path
    longint from_cycle;

    function new(tb_orbit orbit, real tx_epoch, string taps, longint from_cycle);
      this.orbit = orbit;
      this.tx_epoch = tx_epoch;
      this.from_cycle = from_cycle;
      set_taps(taps);
    endfunction

    // Taps as delay_samples:gain_db:phase_deg, scaled to unit total power
    function void set_taps(string spec);
      string items[$];
      real fields[$];
      real power = 0.0;
      real weighted = 0.0;
      tap_delay.delete();
      tap_re.delete();
      tap_im.delete();
      split_list(spec, items);
      foreach (items[n]) begin
        real amplitude;
        split_fields(items[n], fields);
        while (fields.size() < 3) fields.push_back(0.0);
        amplitude = $pow(10.0, fields[1] / 20.0);
        tap_delay.push_back(fields[0]);
        tap_re.push_back(amplitude * $cos(fields[2] * PI / 180.0));
        tap_im.push_back(amplitude * $sin(fields[2] * PI / 180.0));
        power += amplitude * amplitude;
        weighted += amplitude * amplitude * fields[0];
      end
      foreach (tap_re[n]) begin
        tap_re[n] /= $sqrt(power);
        tap_im[n] /= $sqrt(power);
      end
      centroid   = weighted / power;
      first_path = tap_delay[0];
      foreach (tap_delay[n]) if (tap_delay[n] < first_path) first_path = tap_delay[n];
      set_first_path(first_path);
    endfunction

    // The profile's first path sits between taps closer than its resolution
    function void set_first_path(real delay);
      first_path = delay;
      early = 0.0;
      late = 0.0;
      foreach (tap_delay[n]) begin
        if (n == 0 || tap_delay[n] - first_path < early) early = tap_delay[n] - first_path;
        if (n == 0 || tap_delay[n] - first_path > late) late = tap_delay[n] - first_path;
      end
    endfunction
  endclass

  // SATELLITE CHANNEL
  // The TX stream s[m] left the satellite at TX time tx_epoch + m. Cycle c of
  // the receiver samples at true time c / (1 + ppm) and sees
  //   sum_i g_i * s(x_i) * exp(-j*2*pi*fc*(D + tau_i/fs)) * exp(j*phi_pn) + noise
  // with x_i = c / (1 + ppm) - D*fs - tau_i - tx_epoch and D the light time.
  class tb_channel;
    localparam int HALF = 24;  // interpolator taps on each side
    localparam int PHASES = 1024;
    localparam real KAISER_BETA = 9.0;

    // TX stream
    real tx_re[];
    real tx_im[];
    int tx_length;
    real tx_power;

    // geometry and clock
    tb_orbit orbit;
    real carrier_hz;
    real clock_ppm;
    real tx_epoch;
    bit tx_repeat;  // TX index wraps modulo the stream length

    // links in the order of their first cycle; link 0 holds from the start
    tb_link links[$];
    real centroid;  // of link 0

    // the other satellite, seen through this beam's sidelobe
    tb_channel leak_source;
    real leak_amplitude;

    // noise-free baseband of the last cycle asked for
    longint clean_cycle;
    real clean_re;
    real clean_im;

    // impairments
    real snr_db;
    bit noise_on;
    real noise_sigma;  // per component
    real pn_linewidth_hz;
    real pn_sigma;
    real pn_phase;
    longint block_start[$];
    longint block_end[$];
    real gain;
    tb_rng rng;
    longint next_cycle;

    // interpolator kernel, (PHASES + 1) rows of 2 * HALF taps
    real kernel[];

    function new(tb_orbit orbit, real carrier_hz, real tx_epoch, real clock_ppm,
                 longint unsigned seed);
      this.orbit = orbit;
      this.carrier_hz = carrier_hz;
      this.tx_epoch = tx_epoch;
      this.clock_ppm = clock_ppm;
      rng = new(seed);
      noise_on = 0;
      noise_sigma = 0.0;
      pn_linewidth_hz = 0.0;
      pn_sigma = 0.0;
      pn_phase = 0.0;
      next_cycle = 0;
      tx_length = 0;
      tx_power = 1.0;
      tx_repeat = 0;
      leak_source = null;
      leak_amplitude = 0.0;
      clean_cycle = -1;
      begin
        tb_link first = new(orbit, tx_epoch, "0:0:0", 0);
        links.push_back(first);
      end
      set_taps("0:0:0");
      build_kernel();
    endfunction

    // BUILD
    static function real bessel_i0(real x);
      real sum = 1.0;
      real term = 1.0;
      for (int k = 1; k < 40; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    function void build_kernel();
      real norm = bessel_i0(KAISER_BETA);
      kernel = new[(PHASES + 1) * 2 * HALF];
      for (int p = 0; p <= PHASES; p++)
      for (int k = -HALF + 1; k <= HALF; k++) begin
        real u = real'(p) / PHASES - k;
        real sinc = (u == 0.0) ? 1.0 : $sin(PI * u) / (PI * u);
        real ratio = u / HALF;
        real window = (ratio * ratio >= 1.0) ? 0.0 : bessel_i0(
            KAISER_BETA * $sqrt(1.0 - ratio * ratio)
        ) / norm;
        kernel[p*2*HALF+k+HALF-1] = sinc * window;
      end
    endfunction

    function void set_taps(string spec);
      links[0].set_taps(spec);
      centroid = links[0].centroid;
    endfunction

    // A switch of satellite or beam seen by the terminal from a cycle on
    function void add_link(tb_orbit orbit, real tx_epoch, string taps, longint from_cycle);
      tb_link link = new(orbit, tx_epoch, taps, from_cycle);
      links.push_back(link);
    endfunction

    // The transmitter restarts on a new TX epoch from a cycle, beam and taps kept
    function tb_link restart(real tx_epoch, longint from_cycle);
      tb_link link = new links[links.size()-1];
      link.tx_epoch   = tx_epoch;
      link.from_cycle = from_cycle;
      links.push_back(link);
      return link;
    endfunction

    // Whole-sample TX epoch of a link that puts TX sample m at a receive cycle
    function void place(int link, real m, real cycle);
      repeat (3)
      links[link].tx_epoch = $floor(links[link].tx_epoch + cycle - arrival_via(link, m) + 0.5);
    endfunction

    function int link_index(real cycle);
      int index = 0;
      foreach (links[n]) if (real'(links[n].from_cycle) <= cycle) index = n;
      return index;
    endfunction

    function void set_blockage(string spec);
      string items [$];
      real   fields[$];
      block_start.delete();
      block_end.delete();
      split_list(spec, items);
      foreach (items[n]) begin
        split_fields(items[n], fields);
        if (fields.size() < 2) continue;
        block_start.push_back(longint'(fields[0]));
        block_end.push_back(longint'(fields[1]));
      end
    endfunction

    function bit load_tx(string path);
      int fd;
      int count;
      real re, im;
      real buf_re[$], buf_im[$];
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (1) begin
        count = $fscanf(fd, "%f %f", re, im);
        if (count != 2) break;
        buf_re.push_back(re);
        buf_im.push_back(im);
      end
      $fclose(fd);
      set_tx(buf_re, buf_im);
      return tx_length > 0;
    endfunction

    function void set_tx(ref real re[$], ref real im[$]);
      real energy = 0.0;
      tx_length = re.size();
      tx_re = new[tx_length];
      tx_im = new[tx_length];
      foreach (re[m]) begin
        tx_re[m] = re[m];
        tx_im[m] = im[m];
        energy += re[m] * re[m] + im[m] * im[m];
      end
      tx_power = (tx_length > 0) ? energy / tx_length : 1.0;
    endfunction

    // Noise and scaling: SNR is the mean TX sample power over the noise power
    // that falls inside the 3,200 occupied bins of the 4,096, and the sum of
    // signal and noise is scaled to -12 dBFS RMS.
    // The other beam's satellite leaks in level_db below this beam's own.
    // Call before set_impairments, which counts it in the input level.
    function void set_leak(tb_channel source, real level_db);
      leak_source = source;
      leak_amplitude = $pow(10.0, level_db / 20.0) * $sqrt(tx_power / source.tx_power);
    endfunction

    function void set_impairments(real snr_db, bit noise_on, real linewidth_hz);
      real noise_power = 0.0;
      real leak_power = 0.0;
      this.snr_db   = snr_db;
      this.noise_on = noise_on;
      if (noise_on) noise_power = tx_power * (4096.0 / 3200.0) / $pow(10.0, snr_db / 10.0);
      noise_sigma = $sqrt(noise_power / 2.0);
      if (leak_source != null) leak_power = leak_amplitude * leak_amplitude * leak_source.tx_power;
      gain = FULL_SCALE * $pow(10.0, -12.0 / 20.0) / $sqrt(tx_power + leak_power + noise_power);
      pn_linewidth_hz = linewidth_hz;
      pn_sigma = $sqrt(2.0 * PI * linewidth_hz / SAMPLE_RATE);
    endfunction

    // TIME MAPPING
    function real true_samples(real cycle);
      return cycle / (1.0 + clock_ppm * 1.0e-6);
    endfunction

    function real delay_via(int link, real cycle);
      return links[link].orbit.delay_s(true_samples(cycle) / SAMPLE_RATE) * SAMPLE_RATE;
    endfunction

    function real delay_samples(real cycle);
      return delay_via(link_index(cycle), cycle);
    endfunction

    // TX index, real, seen through a tap of extra delay tau at a cycle
    function real position_via(int link, real cycle, real tau);
      return true_samples(cycle) - delay_via(link, cycle) - tau - links[link].tx_epoch;
    endfunction

    function real tx_position(real cycle, real tau);
      return position_via(link_index(cycle), cycle, tau);
    endfunction

    // Receive cycle of TX sample m through the first path of a link
    function real arrival_via(int link, real m);
      real middle = links[link].first_path;
      real cycle = m + links[link].tx_epoch + delay_via(link, m + links[link].tx_epoch) + middle;
      repeat (6) cycle += (m - position_via(link, cycle, middle)) * (1.0 + clock_ppm * 1.0e-6);
      return cycle;
    endfunction

    // Link that carries TX sample m: the one whose own interval holds its arrival
    function int link_of(real m);
      for (int n = links.size() - 1; n >= 0; n--) begin
        real cycle = arrival_via(n, m);
        if (cycle >= real'(links[n].from_cycle) &&
            (n == links.size() - 1 || cycle < real'(links[n+1].from_cycle)))
          return n;
      end
      return 0;
    endfunction

    function real arrival_cycle(real m);
      return arrival_via(link_of(m), m);
    endfunction

    // True carrier offset at a cycle, in hertz of the nominal sample rate
    function real doppler_at(real cycle);
      tb_link link = links[link_index(cycle)];
      return link.orbit.doppler_hz(
          true_samples(cycle) / SAMPLE_RATE, carrier_hz
      ) / (1.0 + clock_ppm * 1.0e-6);
    endfunction

    // INTERPOLATION
    function void interpolate(real x, output real re, output real im);
      longint base;
      real mu;
      int row;
      real weight;
      if (tx_repeat && tx_length > 0 && x >= real'(tx_length))
        x -= real'(tx_length) * $floor(x / real'(tx_length));
      base = longint'($floor(x));
      mu = (x - base) * PHASES;
      row = int'($floor(mu));
      weight = mu - row;
      re = 0.0;
      im = 0.0;
      if (base + HALF < 0 || base - HALF >= tx_length) return;
      if (row >= PHASES) begin
        row = PHASES - 1;
        weight = 1.0;
      end
      for (int k = -HALF + 1; k <= HALF; k++) begin
        longint m = base + k;
        real h;
        if (m < 0 || m >= tx_length) continue;
        h = kernel[row*2*HALF+k+HALF-1] * (1.0 - weight) + kernel[(row+1)*2*HALF+k+HALF-1] * weight;
        re += tx_re[m] * h;
        im += tx_im[m] * h;
      end
    endfunction

    function bit blocked(longint cycle);
      foreach (block_start[n]) if (cycle >= block_start[n] && cycle < block_end[n]) return 1;
      return 0;
    endfunction

    // Noise-free received baseband at a cycle, before scaling
    function void clean(real cycle, output real re, output real im);
      tb_link link = links[link_index(cycle)];
      real delay = link.orbit.delay_s(true_samples(cycle) / SAMPLE_RATE) * SAMPLE_RATE;
      real timing = true_samples(cycle) - delay - link.tx_epoch;
      real cycles_per_sample = carrier_hz / SAMPLE_RATE;
      re = 0.0;
      im = 0.0;
      foreach (link.tap_delay[n]) begin
        real s_re, s_im, turns, angle, c_re, c_im;
        interpolate(timing - link.tap_delay[n], s_re, s_im);
        turns = cycles_per_sample * (delay + link.tap_delay[n]);
        turns = turns - $floor(turns);
        angle = -2.0 * PI * turns;
        c_re  = link.tap_re[n] * $cos(angle) - link.tap_im[n] * $sin(angle);
        c_im  = link.tap_re[n] * $sin(angle) + link.tap_im[n] * $cos(angle);
        re += c_re * s_re - c_im * s_im;
        im += c_re * s_im + c_im * s_re;
      end
    endfunction

    // Noise-free baseband of a whole cycle, computed once for both beams
    function void clean_at(longint cycle, output real re, output real im);
      if (cycle != clean_cycle) begin
        clean(real'(cycle), clean_re, clean_im);
        clean_cycle = cycle;
      end
      re = clean_re;
      im = clean_im;
    endfunction

    // Input word of the next cycle; call once per cycle, in order. A blocked
    // beam loses every satellite and keeps its noise.
    function void receive(output shortint out_i, output shortint out_q);
      real re = 0.0;
      real im = 0.0;
      if (!blocked(next_cycle)) begin
        real rot_re, rot_im;
        clean_at(next_cycle, re, im);
        if (leak_source != null) begin
          real leak_re, leak_im;
          leak_source.clean_at(next_cycle, leak_re, leak_im);
          re += leak_amplitude * leak_re;
          im += leak_amplitude * leak_im;
        end
        if (pn_sigma > 0.0) begin
          rot_re = re * $cos(pn_phase) - im * $sin(pn_phase);
          rot_im = re * $sin(pn_phase) + im * $cos(pn_phase);
          re = rot_re;
          im = rot_im;
        end
      end
      if (pn_sigma > 0.0) pn_phase += pn_sigma * rng.gauss();
      if (noise_on) begin
        re += noise_sigma * rng.gauss();
        im += noise_sigma * rng.gauss();
      end
      out_i = saturate16(gain * re);
      out_q = saturate16(gain * im);
      next_cycle++;
    endfunction
  endclass

  // EPHEMERIS FIT
  // The host fits a cubic in tau = (T - start) / 2^24 samples to the orbit's
  // Doppler (cycles per sample) and delay (samples) by least squares. It
  // knows no clock error and no multipath.
  class tb_ephem_fit;
    tb_orbit orbit;
    real carrier_hz;
    real doppler_error_hz;
    real delay_error;
    real delay_rate_error;  // samples per sample, as a Doppler error implies
    bit predict_rate;
    real doppler[4];  // cycles per sample per tau^k
    real delay[4];  // samples per tau^k

    function new(tb_orbit orbit, real carrier_hz, real doppler_error_hz, real delay_error,
                 bit predict_rate);
      this.orbit = orbit;
      this.carrier_hz = carrier_hz;
      this.doppler_error_hz = doppler_error_hz;
      this.delay_error = delay_error;
      this.predict_rate = predict_rate;
    endfunction

    // Host's prediction at receive time t_samples
    function real predicted_doppler(real t_samples, real start);
      real t = (predict_rate ? t_samples : start) / SAMPLE_RATE;
      return (orbit.doppler_hz(t, carrier_hz) + doppler_error_hz) / SAMPLE_RATE;
    endfunction

    function real predicted_delay(real t_samples);
      return orbit.delay_s(t_samples / SAMPLE_RATE) * SAMPLE_RATE + delay_error +
          delay_rate_error * t_samples;
    endfunction

    static function void solve4(ref real matrix[4][4], ref real rhs[4], output real x[4]);
      real a[4][5];
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) a[r][c] = matrix[r][c];
        a[r][4] = rhs[r];
      end
      for (int col = 0; col < 4; col++) begin
        int pivot = col;
        for (int r = col + 1; r < 4; r++)
        if (abs_real(a[r][col]) > abs_real(a[pivot][col])) pivot = r;
        for (int c = 0; c < 5; c++) begin
          real swap = a[col][c];
          a[col][c]   = a[pivot][c];
          a[pivot][c] = swap;
        end
        for (int r = 0; r < 4; r++)
        if (r != col) begin
          real factor = a[r][col] / a[col][col];
          for (int c = col; c < 5; c++) a[r][c] -= factor * a[col][c];
        end
      end
      for (int r = 0; r < 4; r++) x[r] = a[r][4] / a[r][r];
    endfunction

    // Fit over [start, start + span] in samples of the receive time. The fit
    // runs in u = (t - start) / span and is then rescaled to tau, which keeps
    // the normal equations well conditioned for short spans.
    function void fit(real start, real span);
      localparam int POINTS = 65;
      real normal[4][4];
      real rhs_doppler[4];
      real rhs_delay[4];
      real base_doppler = predicted_doppler(start, start);
      real base_delay = predicted_delay(start);
      real scale = TAU_UNIT / span;
      for (int r = 0; r < 4; r++) begin
        rhs_doppler[r] = 0.0;
        rhs_delay[r]   = 0.0;
        for (int c = 0; c < 4; c++) normal[r][c] = 0.0;
      end
      for (int n = 0; n < POINTS; n++) begin
        real u = 0.5 - 0.5 * $cos(PI * (n + 0.5) / POINTS);  // Chebyshev nodes
        real t = start + u * span;
        real power[4];
        real value_doppler = predicted_doppler(t, start) - base_doppler;
        real value_delay = predicted_delay(t) - base_delay;
        power[0] = 1.0;
        for (int k = 1; k < 4; k++) power[k] = power[k-1] * u;
        for (int r = 0; r < 4; r++) begin
          rhs_doppler[r] += power[r] * value_doppler;
          rhs_delay[r] += power[r] * value_delay;
          for (int c = 0; c < 4; c++) normal[r][c] += power[r] * power[c];
        end
      end
      solve4(normal, rhs_doppler, doppler);
      solve4(normal, rhs_delay, delay);
      for (int k = 1; k < 4; k++) begin
        doppler[k] *= scale ** k;
        delay[k] *= scale ** k;
      end
      doppler[0] += base_doppler;
      delay[0] += base_delay;
    endfunction

    function real eval_doppler(real t, real start);
      real tau = (t - start) / TAU_UNIT;
      return ((doppler[3] * tau + doppler[2]) * tau + doppler[1]) * tau + doppler[0];
    endfunction

    function real eval_delay(real t, real start);
      real tau = (t - start) / TAU_UNIT;
      return ((delay[3] * tau + delay[2]) * tau + delay[1]) * tau + delay[0];
    endfunction
  endclass

  // LLR SINK STALLS
  // none: always ready. short: stalls of 1 to 16 cycles, about 17 % of the
  // time. long: the short stalls plus, about every 150,000 cycles, a stall of
  // 4,000 to 12,000 cycles, which overflows the FIFO at 256-QAM.
  class tb_stall_profile;
    string name;
    tb_rng rng;
    int remaining;

    function new(string name, longint unsigned seed);
      this.name = name;
      rng = new(seed);
      remaining = 0;
    endfunction

    function bit known();
      return name == "none" || name == "short" || name == "long";
    endfunction

    // Ready of the next cycle. Every stall is followed by one ready cycle.
    function bit next_ready();
      if (remaining == 0 && name != "none") begin
        if (name == "long" && rng.below(150000) == 0) remaining = 4000 + int'(rng.below(8001));
        else if (rng.below(40) == 0) remaining = 1 + int'(rng.below(16));
      end
      if (remaining > 0) begin
        remaining--;
        if (remaining == 0) remaining = -1;
        return 0;
      end
      remaining = 0;
      return 1;
    endfunction
  endclass

  // PPS SOURCE
  // Edge k comes at true time first + k * period (in nominal cycles), which
  // the sample clock with its ppm error sees stretched, plus Gaussian jitter.
  class tb_pps_source;
    real first;
    real period;
    real jitter_ns;
    real clock_ppm;
    int dropped[$];
    real drop_chance;
    tb_rng rng;

    function new(real first, real period, real jitter_ns, real clock_ppm, string drops,
                 real drop_chance, longint unsigned seed);
      string items[$];
      this.first = first;
      this.period = period;
      this.jitter_ns = jitter_ns;
      this.clock_ppm = clock_ppm;
      this.drop_chance = drop_chance;
      rng = new(seed);
      split_list(drops, items);
      foreach (items[n]) dropped.push_back(int'(to_long(items[n])));
    endfunction

    // Nominal cycle of edge k on the receiver clock, without jitter
    function real edge_cycle(int k);
      return (first + k * period) * (1.0 + clock_ppm * 1.0e-6);
    endfunction

    // Edge time in ps from reset release, or -1 for a dropped edge
    function real edge_time_ps(int k);
      real jitter = jitter_ns * 1000.0 * rng.gauss();
      foreach (dropped[n]) if (dropped[n] == k) return -1.0;
      if (drop_chance > 0.0 && rng.uniform() < drop_chance) return -1.0;
      return edge_cycle(k) * 2500.0 + jitter;
    endfunction
  endclass

  // SCHEDULED SWITCH
  // One item of the case's switch list with the outcome the testbench expects
  // and what it saw of it.
  class tb_switch_item;
    string kind;  // beam, sat or hand (HANDOVER)
    int chain;  // chain that the entry names
    string action;  // apply, cancel or clear
    longint at;  // apply cycle, the first with T >= SW_TIME
    longint lead;  // samples from the ARM completion to the apply time
    longint arm_cycle;
    longint undo_cycle;  // cancel or clear-all
    string expected;  // apply, reject, cancel, clear or reset (cleared by a datapath reset)
    bit [3:0] reason;  // late, conflict, table full, absent
    int link;  // channel link that the switch starts, -1 for none
    bit [31:0] config_word;
    longint epoch_cycle;
    longint doppler[4];
    longint delay[4];
    int index;
    longint done;
    int marks;
    longint mark_cycle;
    longint due_cycle;  // first slot with T >= SW_TIME
    bit disc_seen;
    bit step_seen;  // the ephemeris stream passed SW_TIME
    longint fcw_step;
    longint fcw_at;
    longint delay_at;
    longint applied_t;  // stamp of its SW_APPLIED event, -1 before one is seen
    int not_ready_mode;  // HANDOVER: mode in its HANDOVER_NOT_READY event, -1 for none
    int mode_at;  // HANDOVER: probed mode of the new chain on the applied sample

    function new(string kind, int chain, string action, longint at, longint lead);
      this.kind = kind;
      this.chain = chain;
      this.action = action;
      this.at = at;
      this.lead = lead;
      arm_cycle = at - lead;
      undo_cycle = arm_cycle + lead / 2;
      expected = "apply";
      reason = 0;
      link = -1;
      config_word = 0;
      epoch_cycle = 0;
      index = -1;
      done = -1;
      marks = 0;
      mark_cycle = -1;
      due_cycle = -1;
      disc_seen = 0;
      step_seen = 0;
      fcw_step = 0;
      fcw_at = 0;
      delay_at = 0;
      applied_t = -1;
      not_ready_mode = -1;
      mode_at = -1;
    endfunction

    function bit handover();
      return kind == "hand";
    endfunction
  endclass

  // LLR SCOREBOARD
  // Checks every accepted beat: whole symbols with the beat count and LLR
  // counts of their modulation, TLAST on the last beat only, symbols of each
  // chain in increasing order, and the drop flag against the gaps in each
  // chain's sequence. Frame numbers and modulations are those of the chain's
  // own satellite.
  class tb_llr_board;
    tb_case cfg;
    int chains;
    int frames[2];
    bit strict;  // no reset or disable, so every gap is a drop
    int frame_base;  // frame number that the block gives to frame 0 of the TX stream
    bit gap_excused[2];  // a reset, disable or mode change of the chain came since its last symbol

    // packet in progress
    bit in_packet;
    int beat;
    int beats;
    int llrs;
    bit [31:0] first_user;

    // sequence of each chain
    bit have_last[2];
    int last_frame[2];
    int last_symbol[2];
    int first_frame[2];
    int first_symbol[2];
    int last_chain;  // chain of the last delivered symbol, -1 before one
    int delivered;
    int delivered_chain[2];
    int delivered_since_reset[2];
    int flagged;
    int missing[2];
    int excused;  // symbols missing across a reset, disable or mode change
    int cross_flags;  // drop flags on a chain's symbol after the other chain's, with no gap of its own
    int beats_total;
    int frame_symbols[int];  // symbols delivered per chain and frame, key chain * 65536 + frame
    longint symbol_cycle[$];  // every delivered symbol
    int symbol_frame[$];
    int symbol_number[$];
    int symbol_chain[$];
    bit symbol_flag[$];
    int extra;  // symbols of frames after the transmitted ones, framing checked only
    int errors;

    function new(tb_case cfg, bit strict, int chains);
      this.cfg = cfg;
      this.strict = strict;
      this.chains = chains;
      frames[0] = int'(cfg.whole("frames", 2));
      frames[1] = int'(cfg.whole("satb_frames", frames[0]));
      frame_base = int'(cfg.whole("frame_base", 0));
      in_packet = 0;
      last_chain = -1;
      for (int c = 0; c < 2; c++) begin
        have_last[c] = 0;
        gap_excused[c] = 0;
        first_frame[c] = -1;
        first_symbol[c] = -1;
        delivered_chain[c] = 0;
        delivered_since_reset[c] = 0;
        missing[c] = 0;
      end
      delivered = 0;
      flagged = 0;
      excused = 0;
      cross_flags = 0;
      beats_total = 0;
      extra = 0;
      errors = 0;
    endfunction

    function void fail(string text);
      errors++;
      $error("LLR: %s", text);
    endfunction

    // Frame of the TX stream that a beat's TUSER names
    function int frame_of(bit [31:0] user);
      bit [15:0] frame = user[22:7] - 16'(frame_base);
      return int'(frame);
    endfunction

    static function int position(int frame, int symbol);
      return frame * 127 + symbol - 1;
    endfunction

    static function int key(int chain, int frame);
      return chain * 65536 + frame;
    endfunction

    function int symbols_of(int chain, int frame);
      return frame_symbols.exists(key(chain, frame)) ? frame_symbols[key(chain, frame)] : 0;
    endfunction

    // Modulation of a frame of a chain's satellite
    function int frame_mod(int chain, int frame);
      string name = (chain == 0) ? "mods" : "satb_mods";
      return mod_code(cfg.per_frame(name, cfg.text("mods", "qpsk"), frame));
    endfunction

    function bit was_delivered(int chain, int frame, int symbol);
      foreach (symbol_chain[n])
      if (symbol_chain[n] == chain && symbol_frame[n] == frame && symbol_number[n] == symbol)
        return 1;
      return 0;
    endfunction

    function void start_symbol(longint cycle, bit [31:0] user);
      int symbol = int'(user[6:0]);
      int frame = frame_of(user);
      int modulation = int'(user[24:23]);
      bit drop = user[25];
      int chain = int'(user[29]);
      int expected_mod;
      int gap;
      if (symbol < 1 || symbol > 127) fail($sformatf("cycle %0d: symbol %0d", cycle, symbol));
      // The receiver goes on after the transmitted frames end, on noise
      if (frame >= frames[chain]) extra++;
      expected_mod = frame_mod(chain, frame);
      if (frame < frames[chain] && modulation != expected_mod)
        fail($sformatf(
             "cycle %0d: chain %0d frame %0d symbol %0d modulation %0d, sent %0d",
             cycle,
             chain,
             frame,
             symbol,
             modulation,
             expected_mod
             ));
      if (have_last[chain]) begin
        gap = position(frame, symbol) - position(last_frame[chain], last_symbol[chain]) - 1;
        if (gap < 0)
          fail($sformatf(
               "cycle %0d: chain %0d frame %0d symbol %0d after frame %0d symbol %0d",
               cycle,
               chain,
               frame,
               symbol,
               last_frame[chain],
               last_symbol[chain]
               ));
        else begin
          if (gap_excused[chain]) excused += gap;
          else missing[chain] += gap;
          // A symbol dropped at the end of the other chain's passes flags the
          // first symbol of this chain that follows it
          if (drop && gap == 0 && last_chain != chain) cross_flags++;
          else if (drop && gap == 0)
            fail($sformatf(
                 "cycle %0d: drop flag on chain %0d frame %0d symbol %0d with no symbol missing",
                 cycle,
                 chain,
                 frame,
                 symbol
                 ));
          if (!drop && gap > 0 && !gap_excused[chain])
            fail($sformatf(
                 "cycle %0d: %0d symbols missing before chain %0d frame %0d symbol %0d, no flag",
                 cycle,
                 gap,
                 chain,
                 frame,
                 symbol
                 ));
        end
      end else begin
        if (first_frame[chain] < 0) begin
          first_frame[chain]  = frame;
          first_symbol[chain] = symbol;
        end
        if (drop && last_chain >= 0 && last_chain != chain) cross_flags++;
      end
      gap_excused[chain] = 0;
      beats = beats_per_symbol(symbol, modulation);
      llrs = data_bins(symbol) * 2 * (modulation + 1);
      beat = 0;
      first_user = user;
      in_packet = 1;
    endfunction

    function void accept(longint cycle, bit [47:0] data, bit [31:0] user, bit last);
      int count = int'(user[28:26]) + 1;
      int expected_count;
      beats_total++;
      if (user[31:30] != 0 || int'(user[29]) >= chains)
        fail($sformatf("cycle %0d: TUSER 31:29 = %0d", cycle, user[31:29]));
      if (!in_packet) start_symbol(cycle, user);
      else if ((user & ~32'h1C00_0000) != (first_user & ~32'h1C00_0000))
        fail($sformatf(
             "cycle %0d: TUSER 0x%08x changed inside a symbol (0x%08x)", cycle, user, first_user));
      expected_count = (llrs - 8 * beat < 8) ? llrs - 8 * beat : 8;
      if (count != expected_count)
        fail($sformatf(
             "cycle %0d: beat %0d of %0d holds %0d LLRs, expected %0d",
             cycle,
             beat,
             beats,
             count,
             expected_count
             ));
      for (int j = 0; j < 8; j++) begin
        bit [5:0] value = data[6*j+:6];
        if (j >= expected_count && value != 0)
          fail($sformatf("cycle %0d: unused LLR slot %0d is %0d", cycle, j, value));
        if (value == 6'b100000) fail($sformatf("cycle %0d: LLR code -32", cycle));
      end
      if (last != (beat == beats - 1))
        fail($sformatf("cycle %0d: TLAST %0d on beat %0d of %0d", cycle, last, beat, beats));
      beat++;
      if (last || beat >= beats) begin
        int chain = int'(first_user[29]);
        in_packet = 0;
        have_last[chain] = 1;
        last_frame[chain] = frame_of(first_user);
        last_symbol[chain] = int'(first_user[6:0]);
        last_chain = chain;
        delivered++;
        delivered_chain[chain]++;
        delivered_since_reset[chain]++;
        if (frame_symbols.exists(key(chain, last_frame[chain])))
          frame_symbols[key(chain, last_frame[chain])]++;
        else frame_symbols[key(chain, last_frame[chain])] = 1;
        symbol_cycle.push_back(cycle);
        symbol_frame.push_back(last_frame[chain]);
        symbol_number.push_back(last_symbol[chain]);
        symbol_chain.push_back(chain);
        symbol_flag.push_back(first_user[25]);
        if (first_user[25]) flagged++;
      end
    endfunction

    // A packet still open at the end is excused only after the transmitted frames
    function bit open_in_sent_frame();
      return in_packet && frame_of(first_user) < frames[first_user[29]];
    endfunction

    // Block reset: a packet in progress is abandoned
    function void block_reset();
      in_packet = 0;
      for (int c = 0; c < 2; c++) begin
        gap_excused[c] = 1;
        delivered_since_reset[c] = 0;
      end
    endfunction

    // Symbols of a chain after its last delivered one up to the last one sent
    function int missing_at_end(int chain);
      if (!have_last[chain] || last_frame[chain] >= frames[chain] || gap_excused[chain]) return 0;
      return position(frames[chain] - 1, 127) - position(last_frame[chain], last_symbol[chain]);
    endfunction
  endclass

endpackage
