#include <algorithm>

#include "mtr_model.h"

namespace mtr {

// 64 x 16 OP

CVec dl_apply(const Sizes& sz, const Record& r, const CVec& s, int layers) {
  const Header h = header_unpack(sz, r.words.at(0));
  const CMat c = record_coefs(sz, r);
  CVec y(sz.ant);
  for (int a = 0; a < sz.ant; ++a) {
    int64_t re = 0, im = 0;
    for (int l = 0; l < layers && l < sz.lay; ++l) {
      const CInt& w = c[l * sz.ant + a];
      re += w.re * s[l].re - w.im * s[l].im;
      im += w.re * s[l].im + w.im * s[l].re;
    }
    y[a] = CInt{saturate(round_shift(re, h.shift), 16), saturate(round_shift(im, h.shift), 16)};
  }
  return y;
}

// GAIN, ROUND AND SATURATE

uint32_t dl_gain(const TenantCfg& cfg, int antenna) {
  return antenna < static_cast<int>(cfg.dl_gain.size()) ? cfg.dl_gain[antenna] : 0x00004000u;
}

static CInt scale_one(const CInt& y, uint32_t g, bool* clip) {
  const int64_t gi = static_cast<int16_t>(g & 0xFFFFu);
  const int64_t gq = static_cast<int16_t>(g >> 16);
  const int64_t pi = y.re * gi - y.im * gq;
  const int64_t pq = y.re * gq + y.im * gi;
  const int64_t ri = (pi + (int64_t(1) << 13)) >> 14;
  const int64_t rq = (pq + (int64_t(1) << 13)) >> 14;
  const CInt z{saturate(ri, 16), saturate(rq, 16)};
  *clip = z.re != ri || z.im != rq;
  return z;
}

CVec dl_scale(const Sizes& sz, const CVec& y, const std::vector<uint32_t>& gains, std::vector<bool>* clip) {
  CVec z(sz.ant);
  if (clip) clip->assign(sz.ant, false);
  for (int a = 0; a < sz.ant; ++a) {
    bool c = false;
    z[a] = scale_one(y[a], a < static_cast<int>(gains.size()) ? gains[a] : 0x00004000u, &c);
    if (clip) (*clip)[a] = c;
  }
  return z;
}

DlSample dl_scale(uint32_t y, uint32_t gain) {
  const CInt v{static_cast<int16_t>(y & 0xFFFFu), static_cast<int16_t>(y >> 16)};
  DlSample s;
  const CInt z = scale_one(v, gain, &s.clip);
  s.z = (static_cast<uint32_t>(z.re) & 0xFFFFu) | ((static_cast<uint32_t>(z.im) & 0xFFFFu) << 16);
  return s;
}

// COMMITTED GAINS

DlGains::DlGains(const Sizes& sz)
    : sz_(sz), gains_(sz.ten, std::vector<uint32_t>(sz.ant, 0x00004000u)), pending_(sz.ten, false), fresh_(sz.ten, true) {}

void DlGains::commit(int tenant) { pending_[tenant] = true; }

std::vector<uint32_t> DlGains::first_vector(int tenant, bool job_start, const TenantCfg& shadow) {
  if ((job_start || fresh_[tenant]) && pending_[tenant]) {
    for (int a = 0; a < sz_.ant; ++a) gains_[tenant][a] = dl_gain(shadow, a);
    pending_[tenant] = false;
  }
  fresh_[tenant] = false;
  return gains_[tenant];
}

void DlGains::soft_reset(int tenant) { fresh_[tenant] = true; }

TenantCfg with_gains(const TenantCfg& cfg, const std::vector<uint32_t>& gains) {
  TenantCfg c = cfg;
  c.dl_gain = gains;
  return c;
}

// MTR_DLOUT STATE

DlOut::DlOut(const Sizes& sz)
    : sz_(sz),
      clips_(sz.ten, std::vector<uint32_t>(sz.ant, 0)),
      sum_(sz.ten, std::vector<uint64_t>(sz.ant, 0)),
      power_(sz.ten, std::vector<uint32_t>(sz.ant, 0)),
      restart_(sz.ten, true),
      report_jid_(sz.ten, 0),
      reports_(sz.ten, 0) {}

DlOut::Result DlOut::step(int tenant, int jid, bool job_start, bool last_of_job, const CVec& y,
                          const std::vector<uint32_t>& gains, bool counted) {
  Result r;
  r.z = dl_scale(sz_, y, gains, &r.clip);
  if (!counted) return r;
  r.any_clip = count(tenant, jid, job_start, last_of_job, r.z, r.clip);
  r.report = last_of_job;
  return r;
}

void DlOut::vector(int tenant, int jid, bool job_start, bool last_of_job, const std::vector<DlSample>& out) {
  CVec z(sz_.ant);
  std::vector<bool> clip(sz_.ant, false);
  for (int a = 0; a < sz_.ant && a < static_cast<int>(out.size()); ++a) {
    z[a] = CInt{static_cast<int16_t>(out[a].z & 0xFFFFu), static_cast<int16_t>(out[a].z >> 16)};
    clip[a] = out[a].clip;
  }
  count(tenant, jid, job_start, last_of_job, z, clip);
}

bool DlOut::count(int tenant, int jid, bool job_start, bool last_of_job, const CVec& z, const std::vector<bool>& clip) {
  // CLIPS
  bool any = false;
  for (int a = 0; a < sz_.ant; ++a) {
    if (!clip[a]) continue;
    any = true;
    clips_[tenant][a] = std::min<uint32_t>(clips_[tenant][a] + 1, 65535);
  }

  // POWER
  const bool restart = job_start || restart_[tenant];
  for (int a = 0; a < sz_.ant; ++a) {
    const uint64_t p = static_cast<uint64_t>(z[a].re * z[a].re + z[a].im * z[a].im);
    sum_[tenant][a] = (restart ? 0 : sum_[tenant][a]) + p;
  }
  restart_[tenant] = false;
  if (last_of_job) {
    for (int a = 0; a < sz_.ant; ++a) power_[tenant][a] = static_cast<uint32_t>((sum_[tenant][a] >> 12) & 0xFFFFFFFFu);
    restart_[tenant] = true;
    report_jid_[tenant] = jid;
    reports_[tenant] = (reports_[tenant] + 1) & 0xFFFFu;
  }
  return any;
}

void DlOut::soft_reset(int tenant) { restart_[tenant] = true; }

uint32_t DlOut::read_clip(int tenant, int antenna) {
  const uint32_t v = clips_[tenant][antenna];
  clips_[tenant][antenna] = 0;
  return v;
}

// DL PACKETS

std::vector<DlBeat> dl_packet(const Sizes& sz, int tenant, int slot, int sym, const std::vector<CVec>& ant,
                              int status) {
  std::vector<DlBeat> beats;
  const int user = ((slot & 0xFF) << 4) | (sym & 0xF);
  for (const CVec& v : ant) beats.push_back(DlBeat{v, false, tenant, user});
  if (status != ST_OK && !beats.empty()) beats.push_back(DlBeat{CVec(sz.ant), false, tenant, user});
  if (!beats.empty()) beats.back().last = true;
  return beats;
}

DlResetOutcome dl_soft_reset(const Sizes& sz, const std::vector<DlResetPacket>& packets) {
  DlResetOutcome r;
  for (const DlResetPacket& p : packets) {
    std::vector<DlBeat> out;
    if (p.complete) {
      out = p.beats;
      r.status.push_back(p.status);
    } else {
      const size_t kept = std::min(p.written, p.beats.size());
      out.assign(p.beats.begin(), p.beats.begin() + static_cast<long>(kept));
      for (DlBeat& b : out) b.last = false;

      // The job's TUSER on the terminating entry
      if (!out.empty()) out.push_back(DlBeat{CVec(sz.ant), true, out.front().tid, out.front().user});
      r.status.push_back(ST_RESET);
    }
    r.packets.push_back(out);
  }
  return r;
}

// DL JOB

DlResult dl_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const Bank& bank, const std::vector<CVec>& s,
                int tenant, int status) {
  DlResult r;
  TenantCfg bank_cfg = cfg;
  bank_cfg.bundle = bank.bundle;
  const int g0 = bank.prb0 / bank_cfg.prbs_per_group();
  std::vector<uint32_t> gains(sz.ant);
  for (int a = 0; a < sz.ant; ++a) gains[a] = dl_gain(cfg, a);

  DlOut out(sz);
  const int total = d.nvec();
  const std::vector<Batch> batches = job_batch_list(d, bank_cfg);
  for (size_t k = 0; k < batches.size(); ++k) {
    const Batch& b = batches[k];
    if (b.first_vec >= static_cast<int>(s.size())) break;
    const Record& rec = bank.records.at(b.group - g0);
    for (int i = b.first_vec; i < b.first_vec + b.nvec && i < static_cast<int>(s.size()); ++i) {
      const CVec y = dl_apply(sz, rec, s[i], d.layers);
      const DlOut::Result o = out.step(0, 0, i == 0, i == total - 1, y, gains);
      r.precoded.push_back(y);
      r.ant.push_back(o.z);
    }
  }
  r.clips.assign(sz.ant, 0);
  for (int a = 0; a < sz.ant; ++a) {
    if (out.reports(0) != 0) r.power.push_back(out.power(0, a));
    r.clips[a] = out.clip(0, a);
  }
  r.beats = dl_packet(sz, tenant, d.slot, d.sym, r.ant, status);
  r.completion = completion_entry(d.tag, status, JOB_DL, 0);
  return r;
}

}  // namespace mtr
