#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kd_model.h"
#include "kd_model_rx.h"

static void usage(void) {
  fprintf(stderr,
          "usage: accuracy_check [--esn0 DB] [--fo-ghz GHZ] [--symbols N] [--seed N] [--p P] [--static] [--qpsk]\n"
          "                      [--field] [--foe-hold] [--mu CMA,RDE,PILOT,DD] [--leak-shift N]\n"
          "                      [--rate-shift N] [--rate-leak N]\n"
          "                      [--cog-shift N] [--cma-hold CLOCKS] [--settle WORDS] [--profile WORDS] [--trace]\n"
          "                      [--timing KP,KI] [--phase RAD] [--ted-trim LSB] [--round-taps]\n"
          "                      [--known-phase] [--snr] [--coarse-error RAD]\n"
          "                      [--dgd-t SYMBOLS] [--sop THETA,PHI] [--sop-rate RAD_S] [--linewidth HZ]\n"
          "                      [--tap-change CLOCKS]\n"
          "                      [--gear CMA_WORDS,MU_CMA_TRACK]\n"
          "Without --esn0 it searches for the Es/N0 at which the receiver gives a BER of 1.0e-2.\n"
          "--trace twice adds the loop state every 64 clocks and the MIMO SINR every 512.\n"
          "--profile prints the bit errors of each transmitted polarization per window of WORDS clocks.\n"
          "--snr prints the noise estimates of every superframe and their means.\n"
          "--coarse-error adds RAD per symbol to the coarse offset when the frequency loop loads it.\n"
          "--sop-rate and --linewidth turn the SOP and the carrier phase from the first word on.\n"
          "--gear sets the CMA words before the gear shift (0 for none) and the CMA step after it.\n"
          "--rate-shift sets the shift of the tap rate of the pilot and DD updates, 0 for a first-order update,\n"
          "and --rate-leak the leak of that rate as a right shift.\n"
          "--tap-change prints the relative change of the taps over every span of CLOCKS clocks.\n");
}

/* Pilot turns as the kd_frame pilot check sees them: the fraction of pilots off the common turn
 * of their superframe, then for the changes and for the lone pilots the mean and largest count in
 * a group and the groups above each limit from 4 to 40. */
static void print_counts(const char *name, const long long *groups_by_count, long long groups) {
  double total = 0.0;
  int largest = 0;
  int count;
  int limit;
  for (count = 0; count <= KD_RX_AGREE_GROUP; count++) {
    total += (double)count * (double)groups_by_count[count];
    if (groups_by_count[count]) largest = count;
  }
  printf(", %s mean %.2f largest %d, groups above", name, groups ? total / (double)groups : 0.0, largest);
  for (limit = 4; limit <= 40; limit += 4) {
    long long above = 0;
    for (count = limit + 1; count <= KD_RX_AGREE_GROUP; count++) above += groups_by_count[count];
    printf(" %d:%lld", limit, above);
  }
}

static void print_turns(const kd_rx_config *config, const kd_rx_result *result) {
  int q;
  for (q = 0; q < 2; q++) {
    printf("RESULT turns esn0=%.2f output %d: slip corrections of both outputs %lld, pilots %lld, off the common turn %.4f,"
           " groups %lld", config->esn0_db, q, result->slips, result->turn_pilots[q],
           result->turn_pilots[q] ? (double)result->turn_wrong[q] / (double)result->turn_pilots[q] : 0.0,
           result->turn_groups[q]);
    print_counts("changes", result->turn_changes[q], result->turn_groups[q]);
    print_counts("lone pilots", result->turn_lone[q], result->turn_groups[q]);
    printf("\n");
  }
}

static int run(const kd_rx_config *config, kd_rx_result *result) {
  int failed = kd_rx_run(config, result);
  printf("Es/N0 %.3f dB: BER %.4e (%lld errors in %lld bits), acquired at clock %lld, %d reacquisitions, tap shift %d, %lld slips,"
         " swap %d conj %d, FOE %.5f rad/symbol, drift %.3f symbols, MER %.2f dB,"
         " zero-LLR bits %.3e with %.3f of them wrong, fine phase %.1f rms %.1f, control word %.1f rms %.1f%s\n",
         config->esn0_db, result->ber, result->errors, result->bits, result->acquired_clock,
         result->reacquisitions, result->tap_shift, result->slips, result->swap, result->conj, result->foe_rad,
         result->drift_symbols, result->mer_db,
         result->bits ? (double)result->erasure_bits / (double)result->bits : 0.0,
         result->erasure_bits ? (double)result->erasure_errors / (double)result->erasure_bits : 0.0,
         result->mu_mean, result->mu_rms, result->word_mean, result->word_rms, failed ? ", COUNT NOT COMPLETED" : "");
  if (config->snr_report) {
    static const char *const names[KD_RX_SNR_KINDS] = {"combined", "corner", "radial", "spread", "moment", "known"};
    int kind;
    printf("RESULT snr esn0=%.2f superframes=%lld", config->esn0_db, result->snr_frames);
    for (kind = 0; kind < KD_RX_SNR_KINDS; kind++)
      printf(" %s=%.2f,%.2f", names[kind], result->snr_db[kind][0], result->snr_db[kind][1]);
    printf(" dB\n");
    print_turns(config, result);
  }
  fflush(stdout);
  return failed;
}

int main(int argc, char **argv) {
  const double target = 1.0e-2;
  kd_rx_config config;
  kd_rx_result result;
  double theory;
  double fo_ghz = 0.0;
  double dgd_t = 0.0;
  int search = 1;
  int arg;

  kd_rx_defaults(&config);
  for (arg = 1; arg < argc; arg++) {
    const char *key = argv[arg];
    const char *value = arg + 1 < argc ? argv[arg + 1] : NULL;
    if (!strcmp(key, "--static")) config.static_taps = 1;
    else if (!strcmp(key, "--qpsk")) config.mode_16qam = 0;
    else if (!strcmp(key, "--field")) config.use_field = 1;
    else if (!strcmp(key, "--foe-hold")) config.foe_hold = 1;
    else if (!strcmp(key, "--trace")) config.trace++;
    else if (!strcmp(key, "--round-taps")) config.round_taps = 1;
    else if (!strcmp(key, "--known-phase")) config.known_phase = 1;
    else if (value && !strcmp(key, "--phase")) { config.phase_rad = atof(value); arg++; }
    else if (value && !strcmp(key, "--coarse-error")) { config.coarse_error = atof(value); arg++; }
    else if (value && !strcmp(key, "--sop-rate")) { config.sop_rate_rad_s = atof(value); arg++; }
    else if (value && !strcmp(key, "--linewidth")) { config.linewidth_hz = atof(value); arg++; }
    else if (value && !strcmp(key, "--ted-trim")) { config.ted_trim = atof(value); arg++; }
    else if (value && !strcmp(key, "--timing")) {
      if (sscanf(value, "%d,%d", &config.timing_kp, &config.timing_ki) != 2) {
        usage();
        return 2;
      }
      arg++;
    }
    else if (!strcmp(key, "--snr")) config.snr_report = 1;
    else if (value && !strcmp(key, "--esn0")) { config.esn0_db = atof(value); search = 0; arg++; }
    else if (value && !strcmp(key, "--fo-ghz")) { fo_ghz = atof(value); arg++; }
    else if (value && !strcmp(key, "--symbols")) { config.symbols = atoll(value); arg++; }
    else if (value && !strcmp(key, "--p")) { config.p = atoi(value); arg++; }
    else if (value && !strcmp(key, "--seed")) { config.seed = (unsigned)atoi(value); arg++; }
    else if (value && !strcmp(key, "--cog-shift")) { config.cog_shift = atoi(value); arg++; }
    else if (value && !strcmp(key, "--cma-hold")) { config.cma_hold = atoi(value); arg++; }
    else if (value && !strcmp(key, "--leak-shift")) { config.leak_shift = atoi(value); arg++; }
    else if (value && !strcmp(key, "--rate-shift")) { config.rate_shift = atoi(value); arg++; }
    else if (value && !strcmp(key, "--rate-leak")) { config.rate_leak = atoi(value); arg++; }
    else if (value && !strcmp(key, "--mu")) {
      if (sscanf(value, "%d,%d,%d,%d", &config.mu_shift[0], &config.mu_shift[1], &config.mu_shift[2], &config.mu_shift[3]) != 4) {
        usage();
        return 2;
      }
      arg++;
    }
    else if (value && !strcmp(key, "--settle")) { config.settle_words = atoi(value); arg++; }
    else if (value && !strcmp(key, "--profile")) { config.profile_words = atoi(value); arg++; }
    else if (value && !strcmp(key, "--gear")) {
      if (sscanf(value, "%d,%d", &config.cma_gear, &config.mu_cma_track) != 2) {
        usage();
        return 2;
      }
      arg++;
    }
    else if (value && !strcmp(key, "--tap-change")) { config.tap_change_clocks = atoi(value); arg++; }
    else if (value && !strcmp(key, "--dgd-t")) { dgd_t = atof(value); arg++; }
    else if (value && !strcmp(key, "--sop")) {
      if (sscanf(value, "%lf,%lf", &config.sop_theta_deg, &config.sop_phi_deg) != 2) {
        usage();
        return 2;
      }
      arg++;
    }
    else {
      usage();
      return 2;
    }
  }
  config.fo_hz = fo_ghz * 1e9 * config.p / 128.0;
  config.dgd_ps = dgd_t * 1.0e12 / (config.p * 384.0e6);
  theory = kd_model_esn0_for_ber(config.mode_16qam, target);
  printf("DP-%s, P %d, %lld symbols per polarization, offset %.2f GHz, %s taps, theory %.3f dB for %.1e\n",
         config.mode_16qam ? "16QAM" : "QPSK", config.p, config.symbols, fo_ghz,
         config.static_taps ? "static MMSE" : "adaptive", theory, target);

  if (!search) return run(&config, &result);

  /* secant on log BER against Es/N0, same seed at every point */
  {
    double x[2];
    double y[2];
    int step;
    x[0] = theory + 0.1;
    x[1] = theory + 0.4;
    for (step = 0; step < 2; step++) {
      config.esn0_db = x[step];
      if (run(&config, &result)) return 1;
      y[step] = log10(result.ber / target);
    }
    for (step = 0; step < 6 && fabs(y[1]) > 0.002; step++) {
      double next = x[1] - y[1] * (x[1] - x[0]) / (y[1] - y[0]);
      if (y[1] == y[0] || !isfinite(next)) break;
      x[0] = x[1];
      y[0] = y[1];
      x[1] = next;
      config.esn0_db = next;
      if (run(&config, &result)) return 1;
      y[1] = log10(result.ber / target);
    }
    printf("RESULT accuracy_esn0=%.3f ber=%.4e theory=%.3f loss=%.3f dB\n", x[1], result.ber, theory, x[1] - theory);
    return fabs(y[1]) > 0.01;
  }
}
