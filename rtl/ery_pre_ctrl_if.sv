// Preprocessor timing control, switch handshake and input events

interface ery_pre_ctrl_if;
  import ery_pkg::*;
  import ery_pre_pkg::*;

  // Settings
  logic [BCID_W-1:0] orbit_length;
  logic [ADC_DELAY_W-1:0] adc_delay;

  // Command pulses
  logic resync;

  // Settings switch handshake
  logic set_armed;
  logic set_started;
  logic set_load;

  // Status
  logic phase_locked;
  logic bcid_locked;

  // Event pulses for the counters
  logic strobe_err;
  logic bc0_err;
  logic missing;
  logic beat_error;

  modport regs(
      output orbit_length,
      output adc_delay,
      output resync,
      output set_armed,
      input set_started,
      input set_load,
      input phase_locked,
      input bcid_locked,
      input strobe_err,
      input bc0_err,
      input missing,
      input beat_error
  );

  modport unit(
      input orbit_length,
      input adc_delay,
      input resync,
      input set_armed,
      output set_started,
      output set_load,
      output phase_locked,
      output bcid_locked,
      output strobe_err,
      output bc0_err,
      output missing,
      output beat_error
  );
endinterface
