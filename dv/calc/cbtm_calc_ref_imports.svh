import "DPI-C" function void unbounded_reset(input int q);
import "DPI-C" function void unbounded_entry(
  input int q,
  input longint unsigned arrival,
  input longint unsigned tau,
  output longint unsigned eligible,
  output longint unsigned due
);
import "DPI-C" function void unbounded_departure(
  input int q,
  input longint unsigned departure,
  input longint unsigned eligible,
  input longint unsigned prod_sustain,
  input longint unsigned prod_peak,
  input longint unsigned tau,
  input int overhead,
  output int late
);
import "DPI-C" function void unbounded_switch(
  input int q,
  input longint unsigned now,
  input longint unsigned tau,
  input longint unsigned next_tau,
  input longint unsigned next_debt_limit
);
