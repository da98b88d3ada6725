package lgn_tb_random_pkg;
  import lgn_pkg::*;
  import lgn_tb_pkg::*;

  import "DPI-C" function void lgn_model_data_point(
    int frame,
    int symbol,
    int index,
    output real re,
    output real im
  );

  localparam int MAX_PATHS = 3;
  localparam int MAX_FRAMES = 6;
  localparam int MAX_IMPAIRMENTS = 4;

  typedef enum int {
    STALL_NONE,
    STALL_RANDOM,
    STALL_BOUNDARY
  } stall_mode_e;

  typedef enum int {
    IMPAIR_STEP,
    IMPAIR_DROPOUT,
    IMPAIR_SLIP
  } impairment_e;

  typedef struct {
    int  delay;
    real gain_db;
    real phase;
    real doppler_hz;
  } path_t;

  typedef struct {
    impairment_e kind;
    int ant;
    int frame;
    int offset_per_mille;
    int step_db;
    int length;
  } impairment_t;

  // One top-level scenario. Scalars are drawn by randomize(), and the
  // per-path, per-frame and per-impairment arrays are filled in
  // post_randomize with $urandom, because the simulators handle array
  // sizes in constraints poorly and randomize() is slow.
  class random_scenario;
    int num_ant = 2;
    int max_log2n = 10;
    int max_num_data = 32;

    rand int log2n;
    rand int guard;
    rand int iterations;
    rand int time_interp;
    rand int num_frames;
    rand int longest;
    rand bit back_to_back;
    rand int num_paths;
    rand int doppler_hz;
    rand bit fading;
    rand int clock_ppm;
    rand int cfo_milli;
    rand int snr_db;
    rand int level_db;
    rand int num_steps;
    rand int num_dropouts;
    rand int num_slips;
    rand int ready_duty;
    rand stall_mode_e stall_mode;
    rand int stall_frame;

    path_t paths[MAX_ANT][MAX_PATHS];
    int constellation[MAX_FRAMES];
    int num_data[MAX_FRAMES];
    int gap[MAX_FRAMES];
    impairment_t impairments[MAX_IMPAIRMENTS];
    int num_impairments;

    constraint c_size {
      log2n inside {[8 : max_log2n]};
      guard inside {[0 : 2]};
      iterations inside {[0 : 3]};
      time_interp inside {[0 : 1]};
      time_interp dist {
        1 := 3,
        0 := 1
      };
    }

    // N = 1024 frames take four times as long, so they come fewer and shorter
    constraint c_frames {
      num_frames inside {[2 : MAX_FRAMES - 2]};
      longest inside {[1 : max_num_data]};
      log2n == 10 -> num_frames <= 3;
      log2n == 10 -> longest <= max_num_data / 2;
      longest dist {
        1 := 1,
        [2 : 8] := 3,
        [9 : max_num_data] := 2
      };
    }

    constraint c_channel {
      num_paths inside {[1 : MAX_PATHS]};
      doppler_hz inside {[0 : 1600]};
      doppler_hz dist {
        0 := 2,
        [1 : 400] := 1,
        [401 : 1600] := 1
      };
      fading dist {
        1 := 1,
        0 := 1
      };
      clock_ppm inside {[-50 : 50]};
      clock_ppm dist {
        0 := 2,
        [-50 : -1] := 1,
        [1 : 50] := 1
      };
      cfo_milli inside {[-16000 : 16000]};
      cfo_milli dist {
        [-500 : 500] := 2,
        [-16000 : -501] := 1,
        [501 : 16000] := 1
      };
      snr_db inside {[10 : 30]};
      snr_db dist {
        [10 : 24] := 1,
        [25 : 30] := 2
      };
      level_db inside {[-60 : -40]};
    }

    constraint c_impairments {
      num_steps inside {[0 : 2]};
      num_dropouts inside {[0 : 2]};
      num_slips inside {[0 : 1]};
      num_steps + num_dropouts + num_slips <= MAX_IMPAIRMENTS;
      num_steps dist {
        0 := 2,
        [1 : 2] := 1
      };
      num_dropouts dist {
        0 := 3,
        [1 : 2] := 1
      };
      num_slips dist {
        0 := 3,
        1 := 1
      };
    }

    constraint c_output {
      ready_duty inside {[50 : 100]};
      stall_frame inside {[0 : MAX_FRAMES - 1]};
      stall_frame < num_frames - 1;
      stall_mode == STALL_BOUNDARY -> back_to_back;
    }

    function void post_randomize();
      int size = 1 << log2n;
      int prefix = int'(guard_len(size, guard_e'(guard)));
      int reach = prefix * 3 / 4;

      // Paths within the guard, the first the strongest. Without fading each
      // path has a Doppler shift within plus and minus the drawn maximum, so
      // that the paths beat.
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        for (int p = 0; p < MAX_PATHS; p++) begin
          paths[ant][p].delay = p == 0 ? 0 : $urandom_range(1, reach);
          paths[ant][p].gain_db = p == 0 ? 0.0 : -real'($urandom_range(30, 120)) / 10.0;
          paths[ant][p].phase = real'($urandom_range(0, 6283)) / 1000.0;
          paths[ant][p].doppler_hz = real'($urandom_range(0, 2 * doppler_hz)) - real'(doppler_hz);
        end
      end

      for (int f = 0; f < MAX_FRAMES; f++) begin
        constellation[f] = $urandom_range(0, 2);
        num_data[f] = $urandom_range(1, longest);
        gap[f] = back_to_back ? 0 : $urandom_range(0, 2000);
      end

      num_impairments = 0;
      for (int i = 0; i < num_steps + num_dropouts + num_slips; i++) begin
        impairment_t impairment;
        impairment.kind = i < num_steps ? IMPAIR_STEP :
            i < num_steps + num_dropouts ? IMPAIR_DROPOUT : IMPAIR_SLIP;
        impairment.ant = $urandom_range(0, num_ant - 1);
        impairment.frame = $urandom_range(0, num_frames - 1);
        impairment.offset_per_mille = $urandom_range(0, 999);
        // steps alternate in sign on each antenna, so the level stays in range
        impairment.step_db = $urandom_range(6, 20);
        impairment.length = $urandom_range(50, 400);
        impairments[num_impairments++] = impairment;
      end
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        bit down = $urandom_range(0, 1);
        for (int i = 0; i < num_impairments; i++)
        if (impairments[i].kind == IMPAIR_STEP && impairments[i].ant == ant) begin
          if (down) impairments[i].step_db = -impairments[i].step_db;
          down = !down;
        end
      end
    endfunction

    function string describe();
      string text;
      text = $sformatf(
          "N %0d guard %0d iterations %0d time_interp %0d frames %0d longest %0d back_to_back %0d",
          1 << log2n,
          guard,
          iterations,
          time_interp,
          num_frames,
          longest,
          back_to_back
      );
      text = {
        text,
        $sformatf(
            "; paths %0d doppler %0d Hz fading %0d clock %0d ppm cfo %0d/1000 snr %0d dB level %0d dBFS",
            num_paths,
            doppler_hz,
            fading,
            clock_ppm,
            cfo_milli,
            snr_db,
            level_db
        )
      };
      text = {
        text,
        $sformatf(
            "; steps %0d dropouts %0d slips %0d; ready duty %0d stalls %s at frame %0d",
            num_steps,
            num_dropouts,
            num_slips,
            ready_duty,
            stall_mode.name(),
            stall_frame
        )
      };
      return text;
    endfunction
  endclass

  // Post-equalizer MER from the equalizer probe's log. Each frame start in
  // the log opens the next delivered frame, and every data carrier is
  // compared with the transmitted point on the waveform's unit-power scale.
  class mer_meter;
    localparam real EQ_SCALE = 2048.0;
    real error_sum[int];
    real power_sum[int];
    int carriers[int];
    string problem = "";

    function bit measure(string path, int frames[$]);
      int file;
      int group = -1;
      int frame = -1;
      int log2n, guard, cons, data, frame_count, header_errors;
      int index_of[int];
      int index_symbol = -1;
      int start, sym, carrier, re_part, im_part, reliable;
      string line;
      $fflush();
      file = $fopen(path, "r");
      if (file == 0) begin
        problem = $sformatf("cannot read the probe log %s", path);
        return 0;
      end
      // the first six fields of each line, so that fields added later are skipped
      while ($fgets(
          line, file
      ) != 0) begin
        real sent_re, sent_im, error_re, error_im;
        if ($sscanf(
                line, "%d %d %d %d %d %d", start, sym, carrier, re_part, im_part, reliable
            ) != 6)
          continue;
        if (start != 0) begin
          group++;
          frame = group < frames.size() ? frames[group] : -1;
          if (frame >= 0) begin
            lgn_model_frame_info(frame, log2n, guard, cons, data, frame_count, header_errors);
            error_sum[frame] = 0.0;
            power_sum[frame] = 0.0;
            carriers[frame]  = 0;
          end
          index_symbol = -1;
        end
        if (frame < 0 || sym < 1 || sym > data) continue;
        if (sym != index_symbol) begin
          index_of.delete();
          for (int i = 0; i < lgn_model_data_count(frame, sym); i++)
          index_of[lgn_model_data_carrier(frame, sym, i)] = i;
          index_symbol = sym;
        end
        if (!index_of.exists(carrier)) begin
          problem = $sformatf("frame %0d symbol %0d: carrier %0d is no data carrier", frame, sym,
                              carrier);
          continue;
        end
        lgn_model_data_point(frame, sym, index_of[carrier], sent_re, sent_im);
        error_re = real'(re_part) / EQ_SCALE - sent_re;
        error_im = real'(im_part) / EQ_SCALE - sent_im;
        error_sum[frame] += error_re * error_re + error_im * error_im;
        power_sum[frame] += sent_re * sent_re + sent_im * sent_im;
        carriers[frame]++;
      end
      $fclose(file);
      if (group + 1 != frames.size())
        problem = $sformatf("%0d frames in the probe log, %0d delivered", group + 1, frames.size());
      return problem == "";
    endfunction

    function real frame_mer_db(int frame);
      if (!error_sum.exists(frame) || error_sum[frame] <= 0.0) return 99.0;
      return 10.0 * $log10(power_sum[frame] / error_sum[frame]);
    endfunction

    // MER of the frames together, from their summed error and signal power
    function real mer_db(int frames[$]);
      real error = 0.0;
      real power = 0.0;
      foreach (frames[i])
      if (error_sum.exists(frames[i])) begin
        error += error_sum[frames[i]];
        power += power_sum[frames[i]];
      end
      if (error <= 0.0) return 99.0;
      return 10.0 * $log10(power / error);
    endfunction

    function int expected_carriers(int frames[$]);
      int total = 0;
      foreach (frames[i]) begin
        int log2n, guard, cons, data, frame_count, header_errors;
        lgn_model_frame_info(frames[i], log2n, guard, cons, data, frame_count, header_errors);
        for (int s = 1; s <= data; s++) total += lgn_model_data_count(frames[i], s);
      end
      return total;
    endfunction

    function int measured_carriers(int frames[$]);
      int total = 0;
      foreach (frames[i]) if (carriers.exists(frames[i])) total += carriers[frames[i]];
      return total;
    endfunction
  endclass

  // branch SNRs of one active carrier added with the channel known exactly,
  // as a power ratio
  function automatic real ideal_mrc_snr(int log2n, int carrier, int num_ant, real snr_db[MAX_ANT],
                                        path_t paths[MAX_ANT][MAX_PATHS], int num_paths[MAX_ANT]);
    int  size = 1 << log2n;
    int  bin = carrier - (int'(num_active(size)) - 1) / 2;
    real snr = 0.0;
    for (int ant = 0; ant < num_ant; ant++) begin
      real h_re = 0.0;
      real h_im = 0.0;
      real power = 0.0;
      for (int p = 0; p < num_paths[ant]; p++) begin
        real amplitude = 10.0 ** (paths[ant][p].gain_db / 20.0);
        real angle = paths[ant][p].phase - 2.0 * 3.14159265358979 * real'(bin) *
            real'(paths[ant][p].delay) / real'(size);
        h_re += amplitude * $cos(angle);
        h_im += amplitude * $sin(angle);
        power += amplitude * amplitude;
      end
      snr += (h_re * h_re + h_im * h_im) / power * 10.0 ** (snr_db[ant] / 10.0);
    end
    return snr;
  endfunction

  // MER of ideal maximal-ratio combining: the error powers 1 / SNR are
  // averaged over the carriers, as the measured MER averages them. On a flat
  // channel this is the sum of the branch SNRs.
  function automatic real ideal_mrc_mer_db(int log2n, int num_ant, real snr_db[MAX_ANT],
                                           path_t paths[MAX_ANT][MAX_PATHS],
                                           int num_paths[MAX_ANT]);
    int  active = int'(num_active(1 << log2n));
    real error = 0.0;
    for (int c = 0; c < active; c++)
    error += 1.0 / ideal_mrc_snr(log2n, c, num_ant, snr_db, paths, num_paths);
    return -10.0 * $log10(error / real'(active));
  endfunction

  // hard-decision SNR of ideal maximal-ratio combining: the Gaussian SNR
  // whose bit error rate is the mean over the carriers of their own
  function automatic real ideal_mrc_hard_db(int log2n, int num_ant, real snr_db[MAX_ANT],
                                            path_t paths[MAX_ANT][MAX_PATHS],
                                            int num_paths[MAX_ANT], int constellation);
    int  active = int'(num_active(1 << log2n));
    real ber = 0.0;
    for (int c = 0; c < active; c++)
    ber += gaussian_ber(
        constellation, 10.0 * $log10(ideal_mrc_snr(log2n, c, num_ant, snr_db, paths, num_paths))
    );
    return gaussian_snr_db(constellation, ber / real'(active));
  endfunction

  // complementary error function, fractional error below 1.2e-7
  function automatic real erfc(real x);
    real z = x < 0.0 ? -x : x;
    real t = 1.0 / (1.0 + 0.5 * z);
    real series = -1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 + t * (
        -0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 + t * (
        -0.82215223 + t * 0.17087277))))))));
    real value = t * $exp(-z * z + series);
    return x < 0.0 ? 2.0 - value : value;
  endfunction

  // level of one axis word on the unit-power scale, as the mapper places it
  function automatic real axis_level(int constellation, int word);
    int  half = constellation + 1;
    real magnitude;
    case (constellation)
      0: magnitude = 1.0 / $sqrt(2.0);
      1: magnitude = (word & 1 ? 1.0 : 3.0) / $sqrt(10.0);
      default:
      magnitude = (word & 2 ? (word & 1 ? 3.0 : 1.0) : (word & 1 ? 5.0 : 7.0)) / $sqrt(42.0);
    endcase
    return (word >> (half - 1)) & 1 ? -magnitude : magnitude;
  endfunction

  // bit error rate of the Gray-mapped constellation on a Gaussian channel
  // of this SNR, one axis at a time, every word equally likely
  function automatic real gaussian_ber(int constellation, real snr_db);
    int  half = constellation + 1;
    int  count = 1 << half;
    real sigma = $sqrt(10.0 ** (-snr_db / 10.0) / 2.0);
    real errors = 0.0;
    for (int sent = 0; sent < count; sent++)
    for (int decided = 0; decided < count; decided++) begin
      real low = -1.0e9;
      real high = 1.0e9;
      int  differ = $countones(sent ^ decided);
      if (differ == 0) continue;
      // the region of the decided level between the midpoints to its neighbours
      for (int other = 0; other < count; other++) begin
        real middle = (axis_level(constellation, other) + axis_level(constellation, decided)) / 2.0;
        if (axis_level(constellation, other) < axis_level(constellation, decided) && middle > low)
          low = middle;
        if (axis_level(constellation, other) > axis_level(constellation, decided) && middle < high)
          high = middle;
      end
      low  = (low - axis_level(constellation, sent)) / (sigma * $sqrt(2.0));
      high = (high - axis_level(constellation, sent)) / (sigma * $sqrt(2.0));
      errors += real'(differ) * 0.5 * (erfc(low) - erfc(high));
    end
    return errors / real'(count * half);
  endfunction

  // the SNR at which the constellation gives this bit error rate
  function automatic real gaussian_snr_db(int constellation, real ber);
    real low = -10.0;
    real high = 50.0;
    for (int i = 0; i < 50; i++) begin
      real middle = (low + high) / 2.0;
      if (gaussian_ber(constellation, middle) > ber) low = middle;
      else high = middle;
    end
    return (low + high) / 2.0;
  endfunction

endpackage
