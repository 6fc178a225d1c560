// DEMAP MODEL
import "DPI-C" function int kd_bx_demap_open(input int p);
import "DPI-C" function void kd_bx_demap_reset(input int handle);
import "DPI-C" function void kd_bx_demap_set_symbol(
  input int handle,
  input int pol,
  input int lane,
  input int value
);
import "DPI-C" function void kd_bx_demap_set_sideband(
  input int handle,
  input int value
);
import "DPI-C" function void kd_bx_demap_set_config(
  input int handle,
  input int mode_16qam,
  input int llr_scale_auto,
  input int llr_scale
);
import "DPI-C" function void kd_bx_demap_set_frame(
  input int handle,
  input int swap,
  input int conj,
  input int scale_x,
  input int scale_y,
  input int locked
);
import "DPI-C" function void kd_bx_demap_clock(input int handle);
import "DPI-C" function int kd_bx_demap_reset_word(input int handle);
import "DPI-C" function int kd_bx_demap_tvalid(input int handle);
import "DPI-C" function int kd_bx_demap_llr(
  input int handle,
  input int pol,
  input int lane,
  input int slot
);
import "DPI-C" function int kd_bx_demap_tuser(
  input int handle,
  input int bit_index
);
import "DPI-C" function int kd_bx_demap_commit_done(input int handle);
import "DPI-C" function int kd_bx_demap_sat(input int handle);

// FOE MODEL
import "DPI-C" function int kd_bx_foe_open(input int p);
import "DPI-C" function void kd_bx_foe_reset(input int handle);
import "DPI-C" function void kd_bx_foe_set_symbol(
  input int handle,
  input int pol,
  input int lane,
  input int value
);
import "DPI-C" function void kd_bx_foe_set_sideband(
  input int handle,
  input int value
);
import "DPI-C" function void kd_bx_foe_set_config(
  input int handle,
  input int foe_inc
);
import "DPI-C" function void kd_bx_foe_set_loop(
  input int handle,
  input int track_enable,
  input int kp_shift,
  input int ki_shift
);
import "DPI-C" function void kd_bx_foe_set_control(
  input int handle,
  input int track,
  input int freeze,
  input int reacquire,
  input int coarse_inc,
  input int coarse_valid
);
import "DPI-C" function longint kd_bx_foe_freq(input int handle);
import "DPI-C" function void kd_bx_foe_clock(input int handle);
import "DPI-C" function int kd_bx_foe_reset_word(input int handle);
import "DPI-C" function int kd_bx_foe_symbol(
  input int handle,
  input int pol,
  input int lane
);
import "DPI-C" function int kd_bx_foe_sideband(input int handle);
import "DPI-C" function int kd_bx_foe_phase(input int handle);
import "DPI-C" function int kd_bx_foe_inc(input int handle);
import "DPI-C" function int kd_bx_foe_sat(input int handle);

// MIMO MODEL
import "DPI-C" function int kd_bx_mimo_open(input int p);
import "DPI-C" function void kd_bx_mimo_reset(input int handle);
import "DPI-C" function void kd_bx_mimo_set_sample(
  input int handle,
  input int pol,
  input int index,
  input int value
);
import "DPI-C" function void kd_bx_mimo_set_sideband(
  input int handle,
  input int value
);
import "DPI-C" function void kd_bx_mimo_set_tap(
  input int handle,
  input int out_pol,
  input int in_pol,
  input int tap,
  input int value
);
import "DPI-C" function void kd_bx_mimo_set_control(
  input int handle,
  input int taps_load,
  input int align_x,
  input int align_y,
  input int pos,
  input int pos_valid
);
import "DPI-C" function void kd_bx_mimo_clock(input int handle);
import "DPI-C" function int kd_bx_mimo_reset_word(input int handle);
import "DPI-C" function int kd_bx_mimo_symbol(
  input int handle,
  input int pol,
  input int lane
);
import "DPI-C" function int kd_bx_mimo_symbol_known(
  input int handle,
  input int pol,
  input int lane
);
import "DPI-C" function int kd_bx_mimo_sideband(input int handle);
import "DPI-C" function int kd_bx_mimo_sat(input int handle);

// CPR MODEL
import "DPI-C" function int kd_bx_cpr_open(input int p);
import "DPI-C" function void kd_bx_cpr_reset(input int handle);
import "DPI-C" function void kd_bx_cpr_set_symbol(
  input int handle,
  input int pol,
  input int lane,
  input int value
);
import "DPI-C" function void kd_bx_cpr_set_sideband(
  input int handle,
  input int value
);
import "DPI-C" function void kd_bx_cpr_set_config(
  input int handle,
  input int mode_16qam,
  input int cpr_enable
);
import "DPI-C" function void kd_bx_cpr_set_control(
  input int handle,
  input int freeze,
  input int ref_map,
  input int quadrant_x,
  input int quadrant_y,
  input int quadrant_valid
);
import "DPI-C" function void kd_bx_cpr_set_reacquire(
  input int handle,
  input int reacquire
);
import "DPI-C" function int kd_bx_cpr_armed(input int handle);
import "DPI-C" function int kd_bx_pilot_bits(
  input int pol,
  input int index
);
import "DPI-C" function void kd_bx_cpr_clock(input int handle);
import "DPI-C" function int kd_bx_cpr_reset_word(input int handle);
import "DPI-C" function int kd_bx_cpr_symbol(
  input int handle,
  input int pol,
  input int lane
);
import "DPI-C" function int kd_bx_cpr_sideband(input int handle);
import "DPI-C" function int kd_bx_cpr_sat(input int handle);
import "DPI-C" function int kd_bx_cpr_sat_known(input int handle);
import "DPI-C" function int kd_bx_cpr_symbol_known(
  input int handle,
  input int pol,
  input int lane
);
import "DPI-C" function int kd_bx_cpr_slips(input int handle);
import "DPI-C" function int kd_bx_cpr_early_known(input int handle);
import "DPI-C" function int kd_bx_cpr_early_phase(
  input int handle,
  input int pol,
  input int block
);
import "DPI-C" function int kd_bx_cpr_early_valid(
  input int handle,
  input int block
);

// STIMULUS
localparam real BX_PI = 3.14159265358979323846;

function automatic real bx_uniform();
  return (real'($urandom) + 0.5) / 4294967296.0;
endfunction

function automatic real bx_gauss();
  return $sqrt(-2.0 * $ln(bx_uniform())) * $cos(2.0 * BX_PI * bx_uniform());
endfunction

function automatic bit bx_chance(int percent);
  return $urandom_range(99, 0) < percent;
endfunction

// Grid level of one dimension: 16QAM +/-256, +/-768, QPSK +/-512.
function automatic int bx_level(bit mode_16qam);
  int code = int'($urandom_range(3, 0));
  if (mode_16qam) return (1 - 2 * (code & 1)) * (1 + 2 * (code >> 1)) * 256;
  return (1 - 2 * (code & 1)) * 512;
endfunction

function automatic int bx_clip(int value, int low, int high);
  if (value < low) return low;
  if (value > high) return high;
  return value;
endfunction

// One symbol component near the grid, at a rail or anywhere in the symbol word.
localparam int BX_SYM_RAIL = 2 ** (SYM_W - 1);

function automatic int bx_component(bit mode_16qam, real sigma, int rail_percent);
  int pick = int'($urandom_range(99, 0));
  if (pick < rail_percent) begin
    case ($urandom_range(
        5, 0
    ))
      0: return -BX_SYM_RAIL;
      1: return BX_SYM_RAIL - 1;
      2: return -BX_SYM_RAIL + 1;
      3: return int'($urandom_range(2 * BX_SYM_RAIL - 1, 0)) - BX_SYM_RAIL;
      4:
      return bx_clip(bx_level(mode_16qam) * 2 + int'($urandom_range(64, 0)) - 32, -BX_SYM_RAIL,
                     BX_SYM_RAIL - 1);
      default:
      return (1 - 2 * int'($urandom_range(1, 0))) *
          int'($urandom_range(BX_SYM_RAIL - 1, 3 * BX_SYM_RAIL / 4));
    endcase
  end
  return bx_clip(bx_level(mode_16qam) + int'($floor(sigma * bx_gauss() + 0.5)), -BX_SYM_RAIL,
                 BX_SYM_RAIL - 1);
endfunction

// Mismatch bookkeeping shared by the testbenches: the first few are printed in full, and the
// test stops at the end of the clock that reaches the limit.
int bx_mismatches = 0;
localparam int BX_REPORT_LIMIT = 6;

function automatic string bx_sideband(kd_sb_t sb);
  return $sformatf(
      "valid %0b clean %0b tag %0b commit %0b pos_valid %0b pos %0d",
      sb.valid,
      sb.clean,
      sb.tag,
      sb.commit,
      sb.pos_valid,
      sb.pos
  );
endfunction

function automatic void bx_mismatch(string what);
  bx_mismatches++;
  if (bx_mismatches <= BX_REPORT_LIMIT) $display("MISMATCH %0d: %s", bx_mismatches, what);
endfunction
