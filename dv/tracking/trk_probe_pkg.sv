// Events seen by the probes bound into the gain and lock units of lgn_tracking
package trk_probe_pkg;

  import lgn_pkg::*;
  import lgn_track_pkg::*;

  typedef struct {
    longint cycle;
    gain_result_t result;
  } probe_result_t;

  typedef struct {
    longint cycle;
    gain_status_t status;
  } probe_status_t;

  typedef struct {
    longint cycle;
    mode_event_t event_word;
  } probe_mode_t;

  typedef struct {
    longint cycle;
    sync_event_t event_word;
  } probe_sync_t;

  typedef struct {
    longint cycle;
    freq_step_t step;
  } probe_step_t;

  bit gain_bound = 0;
  bit lock_bound = 0;
  longint probe_cycle = 0;
  probe_result_t results[$];
  probe_status_t statuses[$];
  probe_mode_t modes[$];
  probe_sync_t syncs[$];
  probe_step_t steps[$];

endpackage
