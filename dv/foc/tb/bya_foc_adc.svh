// ============================================================================
// bya_foc_adc.svh : phase-current ADC with conversion delay and errors
// ============================================================================

// Rates are per 1024 draws. Each conversion request latches every channel at
// once, then returns one sample per cycle at most, in random channel order.
class bya_foc_adc;
  typedef struct {
    tb_sample_t sample;
    longint     not_before;
  } entry_t;

  bya_foc_rng rng;
  int         channels;
  int         delay_min;
  int         delay_max;
  int         gap_max;
  int         noise;
  real        gain_error[TB_CHANNELS_MAX];
  int         offset_error[TB_CHANNELS_MAX];
  int         error_rate;
  bit         retry;
  int         drop_rate;
  int         stray_rate;
  int         stray_value;
  bit         stray_any_channel;
  entry_t     queue[$];
  longint     conversions;
  longint     samples_sent;
  longint     errors_sent;
  longint     strays_sent;
  longint     dropped;

  function new(int channels, int unsigned seed);
    rng               = new(seed);
    this.channels     = channels;
    delay_min         = 4;
    delay_max         = 16;
    gap_max           = 1;
    noise             = 0;
    error_rate        = 0;
    retry             = 1'b1;
    drop_rate         = 0;
    stray_rate        = 0;
    stray_value       = 64;
    stray_any_channel = 1'b0;
    for (int c = 0; c < TB_CHANNELS_MAX; c++) begin
      gain_error[c]   = 1.0;
      offset_error[c] = 0;
    end
  endfunction

  function int convert(int channel, real current);
    real counts;
    int  value;
    counts = current * 32768.0 * gain_error[channel];
    if (counts > 40000.0) counts = 40000.0;
    if (counts < -40000.0) counts = -40000.0;
    value = int'(counts) + offset_error[channel] + rng.range(-noise, noise);
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return value;
  endfunction

  function void trigger(real current[TB_CHANNELS_MAX], longint cycle);
    int         order  [$];
    tb_sample_t retries[$];
    longint     at;

    conversions++;
    for (int c = 0; c < channels; c++) order.push_back(c);
    for (int i = channels - 1; i > 0; i--) begin
      int j;
      int swap;
      j        = rng.below(i + 1);
      swap     = order[i];
      order[i] = order[j];
      order[j] = swap;
    end

    at = cycle + 1 + rng.range(delay_min, delay_max);
    foreach (order[i]) begin
      tb_sample_t sample;
      int         c;
      c              = order[i];
      sample.valid   = 1'b1;
      sample.channel = 4'(c);
      sample.value   = 16'(convert(c, current[c]));
      sample.error   = 1'b0;
      if (rng.chance(drop_rate)) begin
        dropped++;
        continue;
      end
      if (rng.chance(error_rate)) begin
        tb_sample_t flagged;
        flagged       = sample;
        flagged.error = 1'b1;
        flagged.value = 16'(rng.range(-4096, 4095));
        queue.push_back('{flagged, at});
        errors_sent++;
        if (retry) retries.push_back(sample);
      end else begin
        queue.push_back('{sample, at});
      end
      at += 1 + rng.below(gap_max + 1);
    end
    foreach (retries[i]) begin
      queue.push_back('{retries[i], at});
      at += 1 + rng.below(gap_max + 1);
    end
  endfunction

  // Sample to present in this cycle; a sample not taken waits for the next
  function tb_sample_t next(longint cycle);
    tb_sample_t sample;
    sample = '0;
    if (queue.size() != 0 && queue[0].not_before <= cycle) begin
      sample = queue.pop_front().sample;
      samples_sent++;
    end else if (stray_rate != 0 && rng.chance(stray_rate)) begin
      sample.valid   = 1'b1;
      sample.channel = 4'(stray_any_channel ? rng.below(16) : rng.below(channels));
      sample.value   = 16'(rng.range(-stray_value, stray_value));
      sample.error   = rng.chance(128);
      strays_sent++;
    end
    return sample;
  endfunction

  function void flush();
    queue.delete();
  endfunction

  function bit busy();
    return queue.size() != 0;
  endfunction
endclass
