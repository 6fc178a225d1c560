import "DPI-C" function void kd_model_set(
  input string key,
  input real   value
);
import "DPI-C" function void kd_model_start();
import "DPI-C" function real kd_model_get(input string key);
import "DPI-C" function void kd_model_step(input int clkctl);
import "DPI-C" function int kd_model_adc(
  input int lane,
  input int index
);
import "DPI-C" function int kd_model_tx_bits(
  input int pol,
  input longint symbol_index
);
import "DPI-C" function longint kd_model_tx_count();
import "DPI-C" function int kd_model_tx_pos(input longint symbol_index);
import "DPI-C" function int kd_model_static_tap(
  input int out_pol,
  input int in_pol,
  input int tap
);
import "DPI-C" function real kd_model_theory_ber(
  input int  mode_16qam,
  input real esn0_db
);
import "DPI-C" function real kd_model_esn0_for_ber(
  input int  mode_16qam,
  input real ber
);
import "DPI-C" function real kd_model_ideal_ber(
  input int mode_16qam,
  input real esn0_db,
  input longint symbols,
  input int seed
);
import "DPI-C" function real kd_model_wall_seconds();
