#include <math.h>
#include <stdio.h>

#include "kd_model.h"

/* Ideal double-precision receiver against Gray AWGN theory, at BER 1e-2 and 1e-3. */
int main(void) {
  static const double targets[2] = {1e-2, 1e-3};
  static const long long symbols[2] = {1 << 17, 1 << 19};
  const char *names[2] = {"QPSK", "16QAM"};
  int failed = 0;
  int mode;
  int point;

  printf("%-6s %8s %10s %12s %10s %8s\n", "mode", "target", "Es/N0 dB", "measured", "loss dB", "result");
  for (mode = 0; mode < 2; mode++) {
    for (point = 0; point < 2; point++) {
      double esn0 = kd_model_esn0_for_ber(mode, targets[point]);
      double ber = kd_model_ideal_ber(mode, esn0, symbols[point], 1 + 2 * mode + point);
      double loss = ber > 0.0 ? esn0 - kd_model_esn0_for_ber(mode, ber) : INFINITY;
      int ok = fabs(loss) <= 0.1;
      printf("%-6s %8.1e %10.3f %12.4e %10.3f %8s\n", names[mode], targets[point], esn0, ber,
             loss, ok ? "ok" : "FAIL");
      failed |= !ok;
    }
  }
  printf("%s\n", failed ? "theory check FAILED" : "theory check passed");
  return failed;
}
