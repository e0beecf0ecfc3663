#include "orw_lsu.h"

namespace orw {

uint64_t LoadStoreUnit::present(const LsuRequest &request) {
  const uint64_t id = next_id_++;
  Access &access = accesses_[id];
  access.request = request;

  WarpQueue &queue = warps_[request.warp];
  if (queue.discarding) {
    access.discarded = true;
    ++discards;
  } else if (request.bad) {
    queue.discarding = true;
  }

  // at half rate a store is performed once its high half is here, and not at all if either half is bad
  if (request.store && half_rate_) {
    if (request.half == 0) {
      access.waiting_high = true;
      queue.open_store = id;
    } else if (queue.open_store) {
      Access &low = accesses_.at(queue.open_store);
      low.partner = id;
      low.waiting_high = false;
      access.partner = queue.open_store;
      queue.open_store = 0;
      if (!low.discarded && !access.discarded && low.request.bad != request.bad) ++split_faults;
    }
  }
  queue.order.push_back(id);
  return id;
}

bool LoadStoreUnit::poisoned(uint64_t id) const {
  const auto found = accesses_.find(id);
  return found != accesses_.end() && (found->second.request.bad || found->second.discarded);
}

bool LoadStoreUnit::discarded(uint64_t id) const {
  const auto found = accesses_.find(id);
  return found != accesses_.end() && found->second.discarded;
}

bool LoadStoreUnit::answerable(uint64_t id) const {
  const auto found = accesses_.find(id);
  if (found == accesses_.end()) return false;
  const Access &access = found->second;
  return !access.waiting_high || access.discarded || access.request.bad;
}

void LoadStoreUnit::write_lanes(const LsuRequest &request) {
  for (int lane = 0; lane < kLanes; ++lane)
    if (request.lanes >> lane & 1u) memory_[request.addr[lane]] = request.data[lane];
}

void LoadStoreUnit::perform_one(Access &access) {
  if (access.performed) return;
  access.performed = true;
  if (access.discarded) return;
  const LsuRequest &request = access.request;
  if (!request.store) {
    if (request.bad) return;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!(request.lanes >> lane & 1u)) continue;
      const auto found = memory_.find(request.addr[lane]);
      access.words[lane] = found == memory_.end() ? 0u : found->second;
    }
    return;
  }
  if (access.partner) {
    const auto found = accesses_.find(access.partner);
    if (found == accesses_.end()) return;
    Access &other = found->second;
    other.performed = true;
    if (request.bad || other.request.bad || other.discarded) return;
    write_lanes(request.half ? other.request : request);
    write_lanes(request.half ? request : other.request);
    return;
  }
  if (!request.bad) write_lanes(request);
}

void LoadStoreUnit::perform(uint64_t id, std::array<uint32_t, kLanes> *words) {
  const auto found = accesses_.find(id);
  if (found == accesses_.end()) return;
  Access &target = found->second;

  // older accesses of the warp first. A low store half still waiting for its high half is left, which
  // happens only when another access of the warp came between the halves.
  for (const uint64_t older : warps_[target.request.warp].order) {
    if (older == id) break;
    const auto entry = accesses_.find(older);
    if (entry != accesses_.end() && !entry->second.waiting_high) perform_one(entry->second);
  }
  perform_one(target);
  if (words) *words = target.words;
}

void LoadStoreUnit::answered(uint64_t id) {
  const auto found = accesses_.find(id);
  if (found == accesses_.end()) return;
  const uint32_t warp = found->second.request.warp;
  if (found->second.request.bad && !found->second.discarded)
    warps_[warp].poison_answered = true;
  accesses_.erase(found);
  auto &order = warps_[warp].order;
  while (!order.empty()) {
    const auto entry = accesses_.find(order.front());
    if (entry != accesses_.end() && !entry->second.performed) break;
    order.pop_front();
  }
}

void LoadStoreUnit::warp_done(uint32_t warp) {
  if (warp >= kWarps) return;
  warps_[warp].discarding = false;
  warps_[warp].poison_answered = false;
  warps_[warp].open_store = 0;
}

void LoadStoreUnit::reset() {
  accesses_.clear();
  for (auto &queue : warps_) queue = WarpQueue();
}

bool LoadStoreUnit::discard_held(uint32_t warp) const {
  if (!warps_[warp].discarding || !warps_[warp].poison_answered) return false;
  for (const auto &[id, access] : accesses_)
    if (access.request.warp == warp && access.discarded) return true;
  return false;
}

bool LoadStoreUnit::holds_tag(uint32_t tag) const {
  for (const auto &[id, access] : accesses_)
    if (access.request.tag == tag) return true;
  return false;
}

size_t LoadStoreUnit::outstanding(uint32_t warp) const {
  size_t count = 0;
  for (const auto &[id, access] : accesses_) count += access.request.warp == warp;
  return count;
}

}  // namespace orw
