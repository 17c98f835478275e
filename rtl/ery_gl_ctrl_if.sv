// Global input control, status and events

interface ery_gl_ctrl_if;
  import ery_pkg::*;
  import ery_gl_pkg::*;

  // Settings
  logic [BCID_W-1:0] orbit_length;
  logic [FRAME_DELAY_W-1:0] frame_delay;

  // Command pulses
  logic resync;

  // Menu switch handshake
  logic menu_armed;
  logic menu_started;

  // Status
  logic phase_locked;
  logic bcid_locked;

  // Event pulses for the counters
  logic strobe_err;
  logic bc0_err;
  logic skipped;
  logic [GL_INPUTS-1:0] missed;

  modport regs(
      output orbit_length,
      output frame_delay,
      output resync,
      output menu_armed,
      input menu_started,
      input phase_locked,
      input bcid_locked,
      input strobe_err,
      input bc0_err,
      input skipped,
      input missed
  );

  modport unit(
      input orbit_length,
      input frame_delay,
      input resync,
      input menu_armed,
      output menu_started,
      output phase_locked,
      output bcid_locked,
      output strobe_err,
      output bc0_err,
      output skipped,
      output missed
  );
endinterface
