#include <algorithm>
#include <cmath>
#include <limits>

#include "mtr_model.h"

namespace mtr {

static bool antenna_on(const Sizes& sz, unsigned mask, int a) { return (mask >> (a / sz.lane_ant())) & 1u; }

// Inverse of an n x n complex matrix by Gauss-Jordan with partial pivoting.
static DMat inverse(DMat a, int n) {
  DMat inv(static_cast<size_t>(n) * n, 0.0);
  for (int i = 0; i < n; ++i) inv[i * n + i] = 1.0;
  for (int c = 0; c < n; ++c) {
    int p = c;
    for (int r = c + 1; r < n; ++r)
      if (std::abs(a[r * n + c]) > std::abs(a[p * n + c])) p = r;
    if (p != c)
      for (int k = 0; k < n; ++k) {
        std::swap(a[p * n + k], a[c * n + k]);
        std::swap(inv[p * n + k], inv[c * n + k]);
      }
    CDouble d = 1.0 / a[c * n + c];
    for (int k = 0; k < n; ++k) {
      a[c * n + k] *= d;
      inv[c * n + k] *= d;
    }
    for (int r = 0; r < n; ++r) {
      if (r == c) continue;
      CDouble f = a[r * n + c];
      if (f == 0.0) continue;
      for (int k = 0; k < n; ++k) {
        a[r * n + k] -= f * a[c * n + k];
        inv[r * n + k] -= f * inv[c * n + k];
      }
    }
  }
  return inv;
}

// Regularized Gram A = H^H H + rho I over active antennas and layers (L x L).
static DMat regularized_gram(const Sizes& sz, const DMat& h, unsigned mask, int layers, double rho) {
  DMat a(static_cast<size_t>(layers) * layers, 0.0);
  for (int i = 0; i < layers; ++i)
    for (int j = 0; j < layers; ++j) {
      CDouble s = 0.0;
      for (int n = 0; n < sz.ant; ++n)
        if (antenna_on(sz, mask, n)) s += std::conj(h[n * sz.lay + i]) * h[n * sz.lay + j];
      a[i * layers + j] = s + (i == j ? rho : 0.0);
    }
  return a;
}

DoubleFilter mmse_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double rho) {
  DoubleFilter f;
  DMat ainv = inverse(regularized_gram(sz, h, mask, layers, rho), layers);

  f.w.assign(static_cast<size_t>(sz.lay) * sz.ant, 0.0);
  for (int k = 0; k < layers; ++k)
    for (int n = 0; n < sz.ant; ++n) {
      if (!antenna_on(sz, mask, n)) continue;
      CDouble s = 0.0;
      for (int j = 0; j < layers; ++j) s += ainv[k * layers + j] * std::conj(h[n * sz.lay + j]);
      f.w[k * sz.ant + n] = s;
    }

  // Gain and error variance of the filter actually built: x = W H s + W n.
  f.ainv_diag.assign(sz.lay, 0.0);
  f.gain.assign(sz.lay, 0.0);
  f.sinr.assign(sz.lay, 0.0);
  for (int k = 0; k < layers; ++k) {
    f.ainv_diag[k] = ainv[k * layers + k].real();
    double interference = 0.0;
    double mu = 0.0;
    for (int j = 0; j < layers; ++j) {
      CDouble t = 0.0;
      for (int n = 0; n < sz.ant; ++n) t += f.w[k * sz.ant + n] * h[n * sz.lay + j];
      if (j == k)
        mu = t.real();
      else
        interference += std::norm(t);
    }
    double wnorm = 0.0;
    for (int n = 0; n < sz.ant; ++n) wnorm += std::norm(f.w[k * sz.ant + n]);
    double var = interference + rho * wnorm;
    f.gain[k] = mu;
    f.sinr[k] = var > 0.0 ? mu * mu / var : std::numeric_limits<double>::infinity();
  }
  return f;
}

DMat rzf_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double rho, double power) {
  // H^T conj(H) is the conjugate of H^H H, so A^T with A = H^H H + rho I.
  DMat ainv = inverse(regularized_gram(sz, h, mask, layers, rho), layers);
  DMat p(static_cast<size_t>(sz.ant) * sz.lay, 0.0);
  double frob = 0.0;
  for (int n = 0; n < sz.ant; ++n) {
    if (!antenna_on(sz, mask, n)) continue;
    for (int k = 0; k < layers; ++k) {
      CDouble s = 0.0;
      // (A^T)^-1 = (A^-1)^T, entry (j, k) is A^-1 (k, j).
      for (int j = 0; j < layers; ++j) s += std::conj(h[n * sz.lay + j]) * ainv[k * layers + j];
      p[n * sz.lay + k] = s;
      frob += std::norm(s);
    }
  }
  double g = frob > 0.0 ? std::sqrt(power / frob) : 0.0;
  for (auto& e : p) e *= g;
  return p;
}

DVec apply_double(const Sizes& sz, const DMat& w, const DVec& y, int layers) {
  DVec x(sz.lay, 0.0);
  for (int k = 0; k < layers; ++k) {
    CDouble s = 0.0;
    for (int n = 0; n < sz.ant; ++n) s += w[k * sz.ant + n] * y[n];
    x[k] = s;
  }
  return x;
}

std::vector<double> demap_double(const DVec& x, const DoubleFilter& f, int layers, int mod) {
  const int m = mod_bits(mod);
  const int points = 1 << m;
  std::vector<double> llr;
  llr.reserve(static_cast<size_t>(layers) * m);
  for (int k = 0; k < layers; ++k) {
    double mu = f.gain[k];
    double var = mu * mu / f.sinr[k];
    CDouble z = x[k] / mu;
    double nv = var / (mu * mu);
    std::vector<double> best0(m, std::numeric_limits<double>::infinity());
    std::vector<double> best1(m, std::numeric_limits<double>::infinity());
    for (int label = 0; label < points; ++label) {
      double d = std::norm(z - qam_point(mod, label));
      for (int b = 0; b < m; ++b) {
        auto& best = ((label >> b) & 1) ? best1 : best0;
        if (d < best[b]) best[b] = d;
      }
    }
    for (int b = 0; b < m; ++b) llr.push_back((best1[b] - best0[b]) / nv);
  }
  return llr;
}

// ADMM DETECTION

double box_radius(int mod) {
  double alpha = 0.0;
  for (int label = 0; label < (1 << mod_bits(mod)); ++label) alpha = std::max(alpha, qam_point(mod, label).real());
  return alpha;
}

CDouble box_clip(CDouble v, double alpha) {
  auto clip = [alpha](double t) { return t > alpha ? alpha : (t < -alpha ? -alpha : t); };
  return CDouble(clip(v.real()), clip(v.imag()));
}

AdmmDoubleFilter admm_filter_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double beta) {
  AdmmDoubleFilter f;
  f.layers = layers;
  f.beta = beta;
  f.ainv = inverse(regularized_gram(sz, h, mask, layers, beta), layers);
  f.mf.assign(static_cast<size_t>(sz.lay) * sz.ant, 0.0);
  for (int k = 0; k < layers; ++k)
    for (int n = 0; n < sz.ant; ++n)
      if (antenna_on(sz, mask, n)) f.mf[k * sz.ant + n] = std::conj(h[n * sz.lay + k]);
  f.ainv_diag.assign(sz.lay, 0.0);
  f.sinr.assign(sz.lay, 0.0);
  for (int k = 0; k < layers; ++k) {
    f.ainv_diag[k] = f.ainv[k * layers + k].real();
    f.sinr[k] = 1.0 / (beta * f.ainv_diag[k]);
  }
  return f;
}

AdmmDoubleResult admm_double(const Sizes& sz, const AdmmDoubleFilter& f, const DVec& y, int mod, int iterations,
                             double gamma, bool clip_output) {
  const int layers = f.layers;
  const double alpha = box_radius(mod);
  AdmmDoubleResult r;

  // MATCHED FILTER
  DVec ymf(layers, 0.0);
  for (int k = 0; k < layers; ++k)
    for (int n = 0; n < sz.ant; ++n) ymf[k] += f.mf[k * sz.ant + n] * y[n];

  // ITERATIONS
  DVec z(layers, 0.0), lambda(layers, 0.0), x(layers, 0.0);
  for (int it = 0; it < iterations; ++it) {
    DVec u(layers);
    for (int k = 0; k < layers; ++k) u[k] = ymf[k] + f.beta * (z[k] - lambda[k]);
    for (int k = 0; k < layers; ++k) {
      CDouble s = 0.0;
      for (int j = 0; j < layers; ++j) s += f.ainv[k * layers + j] * u[j];
      x[k] = s;
    }
    for (int k = 0; k < layers; ++k) {
      z[k] = box_clip(x[k] + lambda[k], alpha);
      lambda[k] -= gamma * (z[k] - x[k]);
    }
    DVec xs(sz.lay, 0.0), zs(sz.lay, 0.0), ls(sz.lay, 0.0);
    std::copy(x.begin(), x.end(), xs.begin());
    std::copy(z.begin(), z.end(), zs.begin());
    std::copy(lambda.begin(), lambda.end(), ls.begin());
    r.x.push_back(xs);
    r.z.push_back(zs);
    r.lambda.push_back(ls);
  }

  // OUTPUT
  r.out.assign(sz.lay, 0.0);
  for (int k = 0; k < layers; ++k) r.out[k] = clip_output ? box_clip(x[k], alpha) : x[k];
  return r;
}

DoubleFilter admm_demap_filter(const Sizes& sz, const AdmmDoubleFilter& f) {
  DoubleFilter d;
  d.ainv_diag = f.ainv_diag;
  d.sinr = f.sinr;
  d.gain.assign(sz.lay, 0.0);
  for (int k = 0; k < f.layers; ++k) d.gain[k] = 1.0;
  return d;
}

// ZF PRECODING

double zf_alpha(int layers, double sigma2, double power) { return power > 0.0 ? layers * sigma2 / power : 0.0; }

DVec precode_double(const Sizes& sz, const DMat& p, const DVec& s, int layers) {
  DVec out(sz.ant, 0.0);
  for (int n = 0; n < sz.ant; ++n) {
    CDouble t = 0.0;
    for (int k = 0; k < layers; ++k) t += p[n * sz.lay + k] * s[k];
    out[n] = t;
  }
  return out;
}

}  // namespace mtr
