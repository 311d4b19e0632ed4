#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "mtr_model.h"

using namespace mtr;

// Fixed-point MMSE output against the double filter of the same quantized channel, noise and samples.
int main(int argc, char** argv) {
  const int channels = argc > 1 ? std::atoi(argv[1]) : 2000;
  const int vectors = 12;
  const double amplitude = 1000.0;
  const double target_db = -38.0;
  const int snrs[3] = {10, 20, 30};
  Sizes sz = full_sizes();

  TenantCfg cfg;
  cfg.bundle = BUN_2;
  Desc est;
  est.type = JOB_EST;
  est.prb0 = 0;
  est.nprb = 1;
  est.layers = sz.lay;
  est.mask = 0xF;

  double err[3] = {0, 0, 0}, sig[3] = {0, 0, 0};
  long clipped = 0;
  for (int c = 0; c < channels; ++c) {
    Rng rng(0x5EED0000u + static_cast<uint64_t>(c));
    const int group = c % 3;
    const double noise_var = amplitude * amplitude * std::pow(10.0, -snrs[group] / 10.0);
    const CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), amplitude);
    DMat hd(h.size());
    for (size_t i = 0; i < h.size(); ++i) hd[i] = CDouble(static_cast<double>(h[i].re), static_cast<double>(h[i].im));

    cfg.rho = static_cast<uint32_t>(std::lround(noise_var));
    const Bank bank = est_job(sz, est, cfg, {h});
    const DoubleFilter ref = mmse_double(sz, hd, est.mask, sz.lay, static_cast<double>(cfg.rho));

    for (int v = 0; v < vectors; ++v) {
      DVec s(sz.lay);
      for (auto& e : s) e = qam_point(MOD_QAM256, rng.below(256));
      const DVec n = noise(rng, sz.ant, noise_var);
      CVec y(sz.ant);
      DVec yd(sz.ant);
      for (int a = 0; a < sz.ant; ++a) {
        CDouble t = n[a];
        for (int l = 0; l < sz.lay; ++l) t += hd[a * sz.lay + l] * s[l];
        const int64_t re = std::llround(t.real()), im = std::llround(t.imag());
        y[a] = CInt{saturate(re, 16), saturate(im, 16)};
        if (y[a].re != re || y[a].im != im) ++clipped;
        yd[a] = CDouble(static_cast<double>(y[a].re), static_cast<double>(y[a].im));
      }
      const CVec x = apply(sz, bank.records[0], y, sz.lay);
      const DVec xd = apply_double(sz, ref.w, yd, sz.lay);
      for (int l = 0; l < sz.lay; ++l) {
        const CDouble xf(x[l].re / 4096.0, x[l].im / 4096.0);
        err[group] += std::norm(xf - xd[l]);
        sig[group] += std::norm(s[l]);
      }
    }
  }

  double err_all = 0, sig_all = 0, worst = -1e9;
  for (int g = 0; g < 3; ++g) {
    const double db = 10.0 * std::log10(err[g] / sig[g]);
    std::printf("  SNR %2d dB: fixed-point error %.1f dB relative to the symbols\n", snrs[g], db);
    err_all += err[g];
    sig_all += sig[g];
    worst = std::max(worst, db);
  }
  const double db = 10.0 * std::log10(err_all / sig_all);
  std::printf("  %ld antenna samples clipped to 16 bits\n", clipped);
  std::printf("%s accuracy MMSE symbol error %.1f dB below signal over %d Rayleigh 64x16 channels x %d vectors "
              "(worst SNR point %.1f dB, target at least 38 dB below)\n",
              worst <= target_db && db <= target_db ? "PASS" : "FAIL", -db, channels, vectors, -worst);
  return worst <= target_db && db <= target_db ? 0 : 1;
}
