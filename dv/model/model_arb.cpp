#include <algorithm>

#include "mtr_model.h"

namespace mtr {

TurnArbiter::TurnArbiter(const Sizes& sz, const std::vector<int>& rsv)
    : sz_(sz),
      ten_(int(rsv.size())),
      rsv_(rsv),
      quantum_(rsv.size()),
      credit_(rsv.size(), 0),
      deficit_(rsv.size(), 0),
      offer_(rsv.size()),
      pending_(rsv.size()),
      round_charge_(rsv.size(), 0),
      round_most_(rsv.size(), 0),
      event_charge_(rsv.size(), 0),
      holder_(int(rsv.size()) - 1) {
  for (int t = 0; t < ten_; ++t) {
    rsv_[t] = 0;
    quantum_[t] = 1;
    if (rsv[size_t(t)] != 0) set_rsv(t, rsv[size_t(t)]);
  }
}

void TurnArbiter::set_rsv(int t, int rsv) {
  if (rsv == rsv_[t]) return;
  rsv_[t] = rsv;
  quantum_[t] = turn_quantum(rsv);
  credit_[t] = quantum_[t];
}

int TurnArbiter::settled_credit(int t) const {
  int64_t next = credit_[t];
  if (event_raise_ >= 0) next = std::min<int64_t>(quantum_[t], next + (int64_t(quantum_[t]) << event_raise_));
  return int(next - event_charge_[t]);
}

void TurnArbiter::charge(int t, int amount) {
  charge_now_[t] += amount;
  round_charge_[t] += amount;
  round_most_[t] = std::max(round_most_[t], round_charge_[t]);
}

ArbChoice TurnArbiter::cycle(const ArbInputs& in) {
  ArbChoice choice;
  std::vector<bool> requests(ten_, false);
  std::vector<int> raised = credit_;
  charge_now_.assign(size_t(ten_), 0);
  int raise_now = -1;
  bool any = false;

  // CLASS
  if (in.choice_point) {
    bool reserved = false;
    for (int t = 0; t < ten_; ++t) reserved = reserved || (offer_[t].valid && offer_[t].reserved);
    for (int t = 0; t < ten_; ++t) {
      requests[t] = offer_[t].valid && (!reserved || offer_[t].reserved);
      any = any || requests[t];
    }
    choice.reserved = reserved;
  }

  // ROUND END
  if (any) {
    bool eligible = false;
    for (int t = 0; t < ten_; ++t) eligible = eligible || (requests[t] && credit_[t] > 0);
    if (!eligible) {
      int s = 0;
      for (; s < kRaiseMax; ++s) {
        bool positive = false;
        for (int t = 0; t < ten_; ++t)
          positive = positive || (requests[t] && credit_[t] + (int64_t(quantum_[t]) << s) > 0);
        if (positive) break;
      }
      for (int t = 0; t < ten_; ++t) {
        raised[t] = int(std::min<int64_t>(quantum_[t], credit_[t] + (int64_t(quantum_[t]) << s)));
        round_charge_[t] = 0;
      }
      raise_now = s;
      choice.round_end = true;
      choice.shift = s;
      ++round_ends_;
    }

    // CHOICE
    for (int k = 0; k < ten_; ++k) {
      const int t = (holder_ + k) % ten_;
      if (requests[t] && raised[t] > 0) {
        choice.tenant = t;
        break;
      }
    }
  }

  // CHARGE AT THE CHOICE
  if (choice.tenant >= 0) {
    const int t = choice.tenant;
    const Offer& o = offer_[t];
    const int cost = o.hold + (o.kind == KIND_ADMM && !o.drain ? o.tile : 0);
    choice.charge = cost;
    choice.drain = o.drain;
    charge(t, cost);
    if (choice.reserved && !in.sym_stb) deficit_[t] -= cost;
    pending_[t] = Pending{o.kind == KIND_AUTO && !o.drain, choice.reserved, o.tile};
    holder_ = t;
  }

  // LATE AUTO CHARGE
  std::vector<bool> auto_charged(ten_, false);
  for (int t = 0; t < ten_ && t < int(in.auto_report.size()); ++t) {
    if (in.auto_report[t] == AUTO_NONE || !pending_[t].valid) continue;
    if (in.auto_report[t] == AUTO_ADMM) {
      charge(t, pending_[t].tile);
      if (pending_[t].reserved) {
        // After a strobe the new deficit may not cover the charge, so it stops at zero.
        if (!in.sym_stb) deficit_[t] = std::max(0, deficit_[t] - pending_[t].tile);
        auto_charged[t] = true;
      }
    }
    pending_[t] = Pending();
  }

  // CREDIT REGISTER
  // A credit event is written in the cycle after it and shows from the second cycle after it.
  for (int t = 0; t < ten_; ++t) {
    int64_t next = credit_[t];
    if (event_raise_ >= 0) next = std::min<int64_t>(quantum_[t], next + (int64_t(quantum_[t]) << event_raise_));
    credit_[t] = int(next - event_charge_[t]);
  }
  event_raise_ = raise_now;
  event_charge_ = charge_now_;

  // INTERVAL
  if (in.sym_stb) {
    for (int t = 0; t < ten_; ++t) deficit_[t] = rsv_[t];
  }

  // OFFERS FOR THE NEXT CYCLE
  for (int t = 0; t < ten_; ++t) {
    const bool withheld = t == choice.tenant || in.sym_stb || auto_charged[t] ||
                          (t < int(in.withhold.size()) && in.withhold[t]);
    Offer o;
    if (!withheld && t < int(in.candidate.size()) && in.candidate[t].valid) {
      const ArbCandidate& c = in.candidate[t];
      o.valid = true;
      o.kind = c.kind;
      o.drain = c.drain;
      if (c.drain) {
        // A drain turn holds its vectors' array slots and has no tile ops.
        o.hold = c.nvec;
        o.tile = 0;
      } else {
        o.hold = std::max(c.nvec, span_cycles(sz_));
        o.tile = c.kind == KIND_ADMM || c.kind == KIND_AUTO ? int(tile_term(sz_, c.nvec, c.iter)) : 0;
      }
      o.reserved = deficit_[t] >= o.hold + o.tile;
    }
    offer_[t] = o;
  }

  ++now_;
  return choice;
}

}  // namespace mtr
