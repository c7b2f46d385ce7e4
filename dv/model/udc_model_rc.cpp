#include <algorithm>
#include <stdexcept>

#include "udc_model.h"

namespace udc {

RateController::RateController(const Config& cfg, const Derived& drv, const SlicePlan& plan)
    : cfg_(cfg), drv_(drv), plan_(plan), fmt_(make_format(cfg)) {
  qp_.reserve(drv.Ns);
  c_.reserve(drv.Ns);
}

int RateController::R(int n) const {
  if (n < 0) return 0;
  if (n >= drv_.Ns) return drv_.SB;
  return plan_.R[n];
}

int RateController::cap(int n) const { return n < 0 ? 0 : plan_.cap[n]; }

int RateController::C(int n) const {
  if (n < 0) return 0;
  if (n >= static_cast<int>(c_.size())) throw std::logic_error("rate controller: C(n) before its size");
  return c_[n];
}

int RateController::F(int n) const { return n < 0 ? 0 : C(n) - R(n - drv_.K); }

int RateController::qp(int n) const { return qp_.at(n); }

int RateController::smax_of(int n, int qp) const { return smax(fmt_, plan_.layout[n], qp); }

// QP OF GROUP N
int RateController::request_qp(int n, bool flat, RcDetail* detail) {
  if (n != static_cast<int>(qp_.size())) throw std::logic_error("rate controller: QP requests out of order");
  if (n - kQpLag >= static_cast<int>(c_.size())) throw std::logic_error("rate controller: size of n-3 missing");
  RcDetail d;
  d.F_prev = F(n - kQpLag);
  for (int i = 0; i < kNumThresholds; ++i)
    if (d.F_prev >= drv_.T[i]) ++d.idx;
  d.q1 = std::min(cfg_.qp_table[d.idx], drv_.qp_max);

  const bool first_line = n < drv_.G;
  d.q2 = first_line ? std::clamp(d.q1 + cfg_.first_line_offset, 0, drv_.qp_max) : d.q1;
  d.q3 = flat ? std::min(d.q2, cfg_.flat_qp) : d.q2;

  // guard
  int y = C(n - kQpLag);
  for (int j = n - 2; j < n; ++j)
    if (j >= 0) y = std::max(y + smax_of(j, qp_[j]), R(j - drv_.K));
  d.Y = y;
  int q = d.q3;
  while (q < drv_.qp_max && y + smax_of(n, q) > cap(n)) ++q;
  qp_.push_back(q);
  if (detail) *detail = d;
  return q;
}

int RateController::request_qp(const GroupTag& tag, bool flat, RcDetail* detail) {
  return request_qp(tag.line * drv_.G + tag.group, flat, detail);
}

// STUFFING
int RateController::report_size(int n, int size) {
  if (n != static_cast<int>(c_.size())) throw std::logic_error("rate controller: sizes out of order");
  if (n >= static_cast<int>(qp_.size())) throw std::logic_error("rate controller: size before its QP");
  const int before = C(n - 1);
  const int stuff = std::max(0, R(n - drv_.K) - before - size);
  c_.push_back(before + size + stuff);
  return stuff;
}

}  // namespace udc
