#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "mtr_model.h"

using namespace mtr;

// Fixed-point ZF precoder output against the double precoder of the same quantized channel and layer samples.
int main(int argc, char** argv) {
  const int channels = argc > 1 ? std::atoi(argv[1]) : 2000;
  const int vectors = 12;
  const double amplitude = 1000.0;
  const double target_db = -38.0;
  const double max_power_db = 0.05;
  // sigma^2 is a 32-bit register, so alpha = L sigma^2 / P can only be large at a small P. The three points
  // are RMS outputs of 4,096, 1,024 and 256 LSB per antenna with alpha near 64, 1,000 and 10,000 LSB^2
  // (about 42, 30 and 20 dB below the channel power per entry).
  const uint32_t powers[3] = {1u << 30, 1u << 26, 1u << 22};
  const uint32_t sigma2[3] = {0xFFFFFFFFu, 1000u << 22, 10000u << 18};
  Sizes sz = full_sizes();

  TenantCfg cfg;
  cfg.bundle = BUN_2;
  Desc est;
  est.type = JOB_EST;
  est.kind = KIND_ZF;
  est.prb0 = 0;
  est.nprb = 1;
  est.layers = sz.lay;
  est.mask = 0xF;

  double err[3] = {0, 0, 0}, sig[3] = {0, 0, 0}, worst_power_db = 0;
  long clipped = 0;
  for (int c = 0; c < channels; ++c) {
    // The channels of the symbol-error measurement, then the layer symbols from the same generator.
    Rng rng(0x5EED0000u + static_cast<uint64_t>(c));
    const int group = c % 3;
    const CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), amplitude);
    DMat hd(h.size());
    for (size_t i = 0; i < h.size(); ++i) hd[i] = CDouble(static_cast<double>(h[i].re), static_cast<double>(h[i].im));

    const uint32_t power = powers[group];
    cfg.zf_power = power;
    cfg.zf_sigma2 = sigma2[group];
    const Bank bank = est_job(sz, est, cfg, {h});
    const Record& rec = bank.records[0];
    const double alpha = zf_alpha(sz.lay, static_cast<double>(cfg.zf_sigma2), static_cast<double>(power));
    const DMat p = rzf_double(sz, hd, est.mask, sz.lay, alpha, static_cast<double>(power));

    // Precoder power as written, against P.
    const Header hdr = header_unpack(sz, rec.words[0]);
    const CMat w = record_coefs(sz, rec);
    double frob = 0;
    for (const CInt& e : w) frob += std::norm(CDouble(static_cast<double>(e.re), static_cast<double>(e.im)));
    frob *= std::ldexp(1.0, 2 * (12 - hdr.shift));
    worst_power_db = std::max(worst_power_db, std::fabs(10 * std::log10(frob / power)));

    for (int v = 0; v < vectors; ++v) {
      CVec s(sz.lay);
      DVec sd(sz.lay);
      for (int l = 0; l < sz.lay; ++l) {
        const CDouble x = qam_point(MOD_QAM256, rng.below(256));
        s[l] = CInt{std::llround(4096 * x.real()), std::llround(4096 * x.imag())};
        sd[l] = CDouble(static_cast<double>(s[l].re), static_cast<double>(s[l].im)) / 4096.0;
      }
      const CVec y = dl_apply(sz, rec, s, sz.lay);
      const DVec yd = precode_double(sz, p, sd, sz.lay);
      for (int a = 0; a < sz.ant; ++a) {
        if (std::fabs(yd[a].real()) >= 32767.5 || std::fabs(yd[a].imag()) >= 32767.5) ++clipped;
        err[group] += std::norm(CDouble(static_cast<double>(y[a].re), static_cast<double>(y[a].im)) - yd[a]);
        sig[group] += std::norm(yd[a]);
      }
    }
  }

  double err_all = 0, sig_all = 0, worst = -1e9;
  for (int g = 0; g < 3; ++g) {
    const double db = 10.0 * std::log10(err[g] / sig[g]);
    std::printf("  P 2^%d, alpha %.0f LSB^2: fixed-point error %.1f dB relative to the output\n",
                static_cast<int>(std::log2(powers[g])),
                zf_alpha(sz.lay, static_cast<double>(sigma2[g]), static_cast<double>(powers[g])), db);
    err_all += err[g];
    sig_all += sig[g];
    worst = std::max(worst, db);
  }
  const double db = 10.0 * std::log10(err_all / sig_all);
  std::printf("  %ld antenna samples beyond 16 bits in double, precoder power within %.4f dB of P\n", clipped,
              worst_power_db);
  const bool ok = worst <= target_db && db <= target_db && worst_power_db <= max_power_db;
  std::printf("%s accuracy ZF precoder output error %.1f dB below the output over %d Rayleigh 64x16 channels x %d "
              "vectors (worst point %.1f dB, criterion at least 38 dB below), power within %.3f dB of P "
              "(criterion 0.05 dB)\n",
              ok ? "PASS" : "FAIL", -db, channels, vectors, -worst, worst_power_db);
  return ok ? 0 : 1;
}
