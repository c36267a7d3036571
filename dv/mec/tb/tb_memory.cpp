// ============================================================================
// tb_memory.cpp : memory AXI4 slave, image, attacker and port checker
// ============================================================================

#include "tb_memory.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace tb {

namespace {

constexpr uint64_t kAddressLimit = uint64_t{1} << 40;
constexpr size_t kEarlyBeatLimit = 16;

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

MemoryAccess make_access(uint64_t cycle, bool write, uint8_t id, uint64_t address, int beats, uint8_t resp) {
  MemoryAccess access;
  access.cycle = cycle;
  access.write = write;
  access.id = id;
  access.address = address;
  access.beats = beats;
  access.resp = resp;
  return access;
}

const char* kind_name(int kind) {
  static const char* const names[] = {"data", "MAC", "node", "kind 3"};
  return names[kind & 3];
}

}  // namespace

// ============================================================================
// Image
// ============================================================================

LineBytes MemoryImage::fill(uint64_t line_address) const {
  LineBytes bytes{};
  for (int word = 0; word < 8; ++word) {
    const uint64_t value = mix(seed_ ^ mix(line_address + static_cast<uint64_t>(word)));
    for (int i = 0; i < 8; ++i) bytes[8 * word + i] = static_cast<uint8_t>(value >> (8 * i));
  }
  return bytes;
}

LineBytes MemoryImage::line(uint64_t address) const {
  const uint64_t base = address & ~uint64_t{63};
  const auto found = lines_.find(base);
  return found == lines_.end() ? fill(base) : found->second;
}

void MemoryImage::set_line(uint64_t address, const LineBytes& bytes) { lines_[address & ~uint64_t{63}] = bytes; }

void MemoryImage::read(uint64_t address, uint8_t* bytes, size_t length) const {
  while (length > 0) {
    const uint64_t base = address & ~uint64_t{63};
    const size_t offset = static_cast<size_t>(address - base);
    const size_t count = std::min(length, 64 - offset);
    const LineBytes line_bytes = line(base);
    std::memcpy(bytes, line_bytes.data() + offset, count);
    bytes += count;
    address += count;
    length -= count;
  }
}

void MemoryImage::write(uint64_t address, const uint8_t* bytes, size_t length) {
  while (length > 0) {
    const uint64_t base = address & ~uint64_t{63};
    const size_t offset = static_cast<size_t>(address - base);
    const size_t count = std::min(length, 64 - offset);
    LineBytes line_bytes = line(base);
    std::memcpy(line_bytes.data() + offset, bytes, count);
    lines_[base] = line_bytes;
    bytes += count;
    address += count;
    length -= count;
  }
}

// ============================================================================
// Slave
// ============================================================================

MemorySlave::MemorySlave(uint64_t seed, Report report)
    : image(mix(seed ^ 0x6d656d)), report_(std::move(report)), rng_(mix(seed ^ 0x736c617665)) {}

void MemorySlave::fail(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  report_(std::string("memory port: ") + text);
}

bool MemorySlave::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return static_cast<double>(rng_() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

int MemorySlave::jitter() {
  return knobs.latency_jitter > 0 ? static_cast<int>(rng_() % (knobs.latency_jitter + 1)) : 0;
}

size_t MemorySlave::reads_in_flight() const {
  size_t count = 0;
  for (const auto& transaction : transactions_) count += transaction->write ? 0 : 1;
  return count;
}

size_t MemorySlave::writes_in_flight() const { return transactions_.size() - reads_in_flight(); }

int MemorySlave::fault_hits() const {
  int hits = 0;
  for (const MemoryFault& fault : faults_) hits += fault.hits;
  return hits;
}

bool MemorySlave::was_read(uint64_t address, uint64_t since) const {
  for (const MemoryAccess& access : accesses_) {
    if (!access.write && access.cycle >= since && access.address <= address &&
        address < access.address + 16 * static_cast<uint64_t>(access.beats)) {
      return true;
    }
  }
  return false;
}

void MemorySlave::reset() {
  transactions_.clear();
  conflicts_.clear();
  early_beats_.clear();
  r_current_ = nullptr;
  r_offered_ = nullptr;
  b_offered_ = nullptr;
  have_last_ = false;
  bready_seen_ = false;
  awready_gated_ = false;
  r_wait_ = 0;
  responses_ = MemoryResponses{};
}

// ----------------------------------------------------------------------------
// Attacker
// ----------------------------------------------------------------------------

void MemorySlave::flip_bit(uint64_t address, int bit) {
  uint8_t byte = 0;
  image.read(address, &byte, 1);
  byte ^= static_cast<uint8_t>(1u << (bit & 7));
  image.write(address, &byte, 1);
}

void MemorySlave::swap(uint64_t first, uint64_t second, size_t length) {
  std::vector<uint8_t> a(length);
  std::vector<uint8_t> b(length);
  image.read(first, a.data(), length);
  image.read(second, b.data(), length);
  image.write(first, b.data(), length);
  image.write(second, a.data(), length);
}

void MemorySlave::copy(uint64_t from, uint64_t to, size_t length) {
  std::vector<uint8_t> bytes(length);
  image.read(from, bytes.data(), length);
  image.write(to, bytes.data(), length);
}

// ----------------------------------------------------------------------------
// Request checks
// ----------------------------------------------------------------------------

bool MemorySlave::check_request(const char* channel, uint8_t id, uint64_t address, uint8_t len, uint8_t size,
                                uint8_t burst, uint64_t cycle, uint64_t offered) {
  const unsigned long long at = static_cast<unsigned long long>(cycle);
  const unsigned long long shown = static_cast<unsigned long long>(address);
  const int kind = id >> 6;
  const int index = id & 63;
  bool ok = true;
  if (requests_allowed && !requests_allowed(offered)) {
    fail("cycle %llu: %s 0x%010llx id 0x%02x first offered in cycle %llu, where the block may issue no transaction",
         at, channel, shown, id, static_cast<unsigned long long>(offered));
    ok = false;
  }
  if (burst != 1 || size != 4) {
    fail("cycle %llu: %s 0x%010llx id 0x%02x with burst %u size %u, expected INCR of 16-byte beats", at, channel,
         shown, id, burst, size);
    ok = false;
  }
  if (kind == kKindNone || index >= id_index_limit[kind]) {
    fail("cycle %llu: %s 0x%010llx with id 0x%02x (%s, index %d) outside the ID map", at, channel, shown, id,
         kind_name(kind), index);
    return false;
  }
  const int expect_len = kind == kKindMac ? 0 : 3;
  if (len != expect_len) {
    fail("cycle %llu: %s %s access 0x%010llx with len %u, expected %d", at, channel, kind_name(kind), shown, len,
         expect_len);
    ok = false;
  }
  const uint64_t align = kind == kKindMac ? 16 : 64;
  if (address % align != 0 || address + 16 * (static_cast<uint64_t>(len) + 1) > kAddressLimit) {
    fail("cycle %llu: %s %s access at 0x%010llx is not %llu-byte aligned inside the 40-bit space", at, channel,
         kind_name(kind), shown, static_cast<unsigned long long>(align));
    ok = false;
  }
  if (address_check && !address_check(address, kind, len + 1)) {
    fail("cycle %llu: %s %s access at 0x%010llx (id 0x%02x) outside the area of its kind", at, channel, kind_name(kind),
         shown, id);
    ok = false;
  }
  for (const auto& other : transactions_) {
    if (other->write == (channel[0] == 'A' && channel[1] == 'W') && other->id == id) {
      fail("cycle %llu: %s id 0x%02x reused while its access of 0x%010llx is outstanding", at, channel, id,
           static_cast<unsigned long long>(other->address));
      ok = false;
    }
  }
  return ok;
}

// A MAC beat holds the MACs of two lines. A MAC write covers the half its
// strobes name. A MAC read covers the half of its line, which is known from
// the data read of the same request entry.
void MemorySlave::resolve_mac_reads(Transaction& data_read) {
  for (auto& other : transactions_) {
    Transaction& mac = *other;
    if (mac.write || mac.exact || (mac.id >> 6) != kKindMac || (mac.id & 63) != (data_read.id & 63)) continue;
    const uint64_t half = (data_read.address >> 6) & 1;
    mac.cover_first = mac.address + 8 * half;
    mac.cover_last = mac.cover_first + 7;
    mac.exact = true;
  }
}

void MemorySlave::check_ordering(Transaction& later, uint64_t cycle) {
  for (const auto& other : transactions_) {
    Transaction& earlier = *other;
    if (&earlier == &later || (!earlier.write && !later.write)) continue;
    if (later.cover_first > earlier.cover_last || earlier.cover_first > later.cover_last) continue;
    Conflict conflict;
    conflict.later = &later;
    conflict.earlier = &earlier;
    conflict.cycle = cycle;
    conflicts_.push_back(conflict);
  }
  settle_conflicts();
}

// A pair is a fault once both covers are exact and still overlap
void MemorySlave::settle_conflicts() {
  for (size_t i = 0; i < conflicts_.size();) {
    const Conflict& conflict = conflicts_[i];
    const Transaction& later = *conflict.later;
    const Transaction& earlier = *conflict.earlier;
    if (!later.exact || !earlier.exact) {
      ++i;
      continue;
    }
    if (!later.empty && !earlier.empty && later.cover_first <= earlier.cover_last &&
        earlier.cover_first <= later.cover_last) {
      fail("cycle %llu: %s 0x%010llx (id 0x%02x) to bytes 0x%010llx-0x%010llx, which the outstanding %s of "
           "0x%010llx (id 0x%02x) covers",
           static_cast<unsigned long long>(conflict.cycle), later.write ? "write" : "read",
           static_cast<unsigned long long>(later.address), later.id,
           static_cast<unsigned long long>(later.cover_first), static_cast<unsigned long long>(later.cover_last),
           earlier.write ? "write" : "read", static_cast<unsigned long long>(earlier.address), earlier.id);
    }
    conflicts_.erase(conflicts_.begin() + static_cast<long>(i));
  }
}

void MemorySlave::remove(Transaction* transaction) {
  if (trace) {
    std::printf("memory: %s id 0x%02x 0x%010llx done\n", transaction->write ? "B" : "last R", transaction->id,
                static_cast<unsigned long long>(transaction->address));
  }
  for (size_t i = 0; i < conflicts_.size();) {
    if (conflicts_[i].later == transaction || conflicts_[i].earlier == transaction) {
      ++unresolved_mac_pairs;
      conflicts_.erase(conflicts_.begin() + static_cast<long>(i));
    } else {
      ++i;
    }
  }
  if (r_current_ == transaction) r_current_ = nullptr;
  transactions_.erase(std::find_if(transactions_.begin(), transactions_.end(),
                                   [transaction](const std::unique_ptr<Transaction>& entry) {
                                     return entry.get() == transaction;
                                   }));
}

uint8_t MemorySlave::match_fault(bool write, uint8_t id, uint64_t address, int beats, uint64_t cycle) {
  for (MemoryFault& fault : faults_) {
    if (fault.write != write || fault.count <= 0) continue;
    if (fault.kind >= 0 && fault.kind != (id >> 6)) continue;
    if (address > fault.last || address + 16 * static_cast<uint64_t>(beats) - 1 < fault.first) continue;
    --fault.count;
    ++fault.hits;
    fault_log_.push_back(make_access(cycle, write, id, address, beats, fault.resp));
    return fault.resp;
  }
  return kRespOkay;
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------

void MemorySlave::sample(const MemoryRequests& requests, uint64_t cycle) {
  const unsigned long long at = static_cast<unsigned long long>(cycle);

  // Handshakes held across cycles keep their payload
  if (have_last_) {
    const MemoryRequests& last = last_requests_;
    if (last.arvalid && !last_ar_taken_ &&
        (!requests.arvalid || requests.arid != last.arid || requests.araddr != last.araddr ||
         requests.arlen != last.arlen || requests.arsize != last.arsize || requests.arburst != last.arburst)) {
      fail("cycle %llu: AR changed or dropped before it was taken", at);
    }
    if (last.awvalid && !last_aw_taken_ &&
        (!requests.awvalid || requests.awid != last.awid || requests.awaddr != last.awaddr ||
         requests.awlen != last.awlen || requests.awsize != last.awsize || requests.awburst != last.awburst)) {
      fail("cycle %llu: AW changed or dropped before it was taken", at);
    }
    if (last.wvalid && !last_w_taken_ &&
        (!requests.wvalid || requests.wdata != last.wdata || requests.wstrb != last.wstrb ||
         requests.wlast != last.wlast)) {
      fail("cycle %llu: W changed or dropped before it was taken", at);
    }
  }

  // bready stays high once it has risen, and an R beat waits a bounded time
  if (requests.bready) bready_seen_ = true;
  if (bready_seen_ && !requests.bready) fail("cycle %llu: mem_bready low after it rose", at);
  if (responses_.rvalid && !requests.rready) {
    if (++r_wait_ > static_cast<uint64_t>(knobs.r_wait_limit)) {
      fail("cycle %llu: R beat offered for %llu cycles without rready", at, static_cast<unsigned long long>(r_wait_));
      r_wait_ = 0;
    }
  } else {
    r_wait_ = 0;
  }

  // An address held from the cycle before keeps its first offer cycle
  if (requests.arvalid && !(have_last_ && last_requests_.arvalid && !last_ar_taken_)) ar_offered_ = cycle;
  if (requests.awvalid && !(have_last_ && last_requests_.awvalid && !last_aw_taken_)) aw_offered_ = cycle;

  if (awready_gated_ && responses_.awready && !requests.wvalid) {
    fail("cycle %llu: test error, awready high without wvalid while AW waits for W", at);
  }
  if (awready_gated_ && requests.awvalid && !requests.wvalid) ++aw_held_for_w;

  const bool ar_fire = requests.arvalid && responses_.arready;
  const bool aw_fire = requests.awvalid && responses_.awready;
  const bool w_fire = requests.wvalid && responses_.wready;
  const bool r_fire = responses_.rvalid && requests.rready;
  const bool b_fire = responses_.bvalid && requests.bready;

  // Responses first, so a request in the cycle of a response no longer meets it
  if (b_fire && b_offered_ != nullptr) {
    Transaction* done = b_offered_;
    b_offered_ = nullptr;
    remove(done);
    last_activity = cycle;
  }
  if (r_fire && r_offered_ != nullptr) {
    Transaction* read = r_offered_;
    r_offered_ = nullptr;
    ++read->sent;
    ++read_beats;
    last_activity = cycle;
    if (read->sent == read->beats) {
      remove(read);
    } else if (!knobs.interleave) {
      r_current_ = read;
    }
  }

  if (ar_fire) {
    accept(false, requests.arid, requests.araddr, requests.arlen, requests.arsize, requests.arburst, cycle,
           ar_offered_);
  }
  if (aw_fire) {
    accept(true, requests.awid, requests.awaddr, requests.awlen, requests.awsize, requests.awburst, cycle,
           aw_offered_);
  }
  if (w_fire) {
    WBeat beat;
    beat.data = requests.wdata;
    beat.strobe = requests.wstrb;
    beat.last = requests.wlast;
    take_write_beat(beat, cycle, requests);
  }

  last_requests_ = requests;
  last_ar_taken_ = ar_fire;
  last_aw_taken_ = aw_fire;
  last_w_taken_ = w_fire;
  have_last_ = true;
}

MemorySlave::Transaction* MemorySlave::accept(bool write, uint8_t id, uint64_t address, uint8_t len, uint8_t size,
                                              uint8_t burst, uint64_t cycle, uint64_t offered) {
  const int beats = len + 1;
  check_request(write ? "AW" : "AR", id, address, len, size, burst, cycle, offered);

  auto entry = std::make_unique<Transaction>();
  Transaction& transaction = *entry;
  transaction.write = write;
  transaction.id = id;
  transaction.address = address;
  transaction.beats = beats;
  transaction.serial = serial_++;
  transaction.cycle = cycle;
  transaction.cover_first = address & ~uint64_t{15};
  transaction.cover_last = transaction.cover_first + 16 * static_cast<uint64_t>(beats) - 1;
  transaction.exact = !((id >> 6) == kKindMac && beats == 1);
  transaction.resp = match_fault(write, id, address, beats, cycle);
  if (!write) {
    transaction.due = cycle + static_cast<uint64_t>(knobs.read_latency + jitter());
    transaction.data.resize(beats);
    for (int beat = 0; beat < beats; ++beat) {
      image.read(transaction.cover_first + 16 * static_cast<uint64_t>(beat), transaction.data[beat].data(), 16);
    }
    ++reads_taken[id >> 6];
  } else {
    ++writes_taken[id >> 6];
  }
  last_activity = cycle;
  if (log_accesses) accesses_.push_back(make_access(cycle, write, id, address, beats, transaction.resp));
  transactions_.push_back(std::move(entry));
  if (trace) {
    std::printf("memory @%llu: %s id 0x%02x 0x%010llx %d beats%s\n", static_cast<unsigned long long>(cycle),
                write ? "AW" : "AR", id, static_cast<unsigned long long>(address), beats,
                transaction.resp != kRespOkay ? " (error answer)" : "");
  }

  if (!write && (id >> 6) == kKindData) resolve_mac_reads(transaction);
  if (!write && (id >> 6) == kKindMac) {
    for (const auto& other : transactions_) {
      if (!other->write && (other->id >> 6) == kKindData && (other->id & 63) == (id & 63)) {
        resolve_mac_reads(*other);
      }
    }
  }
  check_ordering(transaction, cycle);
  if (!write && on_read) on_read(address, beats, cycle);
  if (write) attach_beats(cycle);
  return &transaction;
}

// A beat may be taken before its AW, but only while that AW is on offer, and
// it waits here until the AW is taken
void MemorySlave::take_write_beat(const WBeat& beat, uint64_t cycle, const MemoryRequests& requests) {
  ++write_beats;
  last_activity = cycle;
  early_beats_.push_back(beat);
  attach_beats(cycle);
  if (early_beats_.empty()) return;
  if (!requests.awvalid) {
    fail("cycle %llu: W beat taken with no AW offered or outstanding", static_cast<unsigned long long>(cycle));
    early_beats_.clear();
  } else if (early_beats_.size() > static_cast<size_t>(requests.awlen) + 1) {
    fail("cycle %llu: %zu W beats taken ahead of the %d-beat AW on offer", static_cast<unsigned long long>(cycle),
         early_beats_.size(), requests.awlen + 1);
    early_beats_.clear();
  }
}

// W beats go to the writes in AW order
void MemorySlave::attach_beats(uint64_t cycle) {
  while (!early_beats_.empty()) {
    Transaction* target = nullptr;
    for (auto& transaction : transactions_) {
      if (transaction->write && !transaction->complete) {
        target = transaction.get();
        break;
      }
    }
    if (target == nullptr) return;
    const WBeat beat = early_beats_.front();
    early_beats_.pop_front();
    target->data.push_back(beat.data);
    target->strobes.push_back(beat.strobe);
    const bool last = static_cast<int>(target->data.size()) == target->beats;
    if (beat.last != last) {
      fail("cycle %llu: wlast %d on beat %zu of the %d-beat write to 0x%010llx", static_cast<unsigned long long>(cycle),
           beat.last ? 1 : 0, target->data.size() - 1, target->beats, static_cast<unsigned long long>(target->address));
    }
    if (last) finish_write(*target, cycle);
  }
}

void MemorySlave::finish_write(Transaction& write, uint64_t cycle) {
  write.complete = true;
  write.due = cycle + static_cast<uint64_t>(knobs.write_latency + jitter());
  const uint64_t base = write.address & ~uint64_t{15};
  if (trace) {
    std::printf("memory @%llu: W id 0x%02x 0x%010llx landed, strobes 0x%04x\n", static_cast<unsigned long long>(cycle),
                write.id, static_cast<unsigned long long>(write.address), write.strobes[0]);
  }

  // A MAC write covers the half of the beat its strobes name. A beat with
  // no strobes writes nothing: it is how a write cut short by a lock or a
  // zeroize sends the beats its AW still owes.
  if (!write.exact) {
    const uint16_t strobe = write.strobes[0];
    if (strobe == 0) {
      write.empty = true;
    } else if (strobe == 0x00ff || strobe == 0xff00) {
      write.cover_first = base + (strobe == 0xff00 ? 8 : 0);
      write.cover_last = write.cover_first + 7;
    } else {
      fail("cycle %llu: MAC write id 0x%02x at 0x%010llx with strobes 0x%04x, not one 8-byte half",
           static_cast<unsigned long long>(cycle), write.id, static_cast<unsigned long long>(write.address), strobe);
    }
    write.exact = true;
    settle_conflicts();
  }

  for (int beat = 0; beat < write.beats; ++beat) {
    if ((write.id >> 6) != kKindMac && write.strobes[beat] != 0xffff && write.strobes[beat] != 0) {
      fail("cycle %llu: write id 0x%02x beat %d with strobes 0x%04x, expected all or none",
           static_cast<unsigned long long>(cycle), write.id, beat, write.strobes[beat]);
    }
    for (int byte = 0; byte < 16; ++byte) {
      if (!(write.strobes[beat] >> byte & 1)) continue;
      const uint64_t address = base + 16 * static_cast<uint64_t>(beat) + static_cast<uint64_t>(byte);
      if (write.resp == kRespOkay) image.write(address, &write.data[beat][byte], 1);
    }
  }
  if (on_write) on_write(write.address, write.data, write.strobes, write.resp != kRespOkay, cycle);
}

const MemoryResponses& MemorySlave::drive(uint64_t cycle) {
  MemoryResponses next;
  next.arready = chance(knobs.ar_ready);
  next.awready = chance(knobs.aw_ready);
  bool beats_wanted = knobs.w_before_aw;
  for (const auto& transaction : transactions_) {
    if (transaction->write && !transaction->complete) beats_wanted = true;
  }
  next.wready = beats_wanted && chance(knobs.w_ready);

  // R: an offered beat stays until taken
  Transaction* offer = r_offered_;
  if (offer == nullptr) {
    std::vector<Transaction*> candidates;
    bool oldest_read = true;
    for (const auto& entry : transactions_) {
      Transaction* read = entry.get();
      if (read->write) continue;
      const bool first = oldest_read;
      oldest_read = false;
      if (!knobs.reorder && !first) break;
      if (r_current_ != nullptr && read != r_current_) continue;
      if (read->due + static_cast<uint64_t>(read->sent) > cycle) continue;
      bool older_same_id = false;
      for (const auto& other : transactions_) {
        if (!other->write && other->id == read->id && other->serial < read->serial) older_same_id = true;
      }
      if (!older_same_id) candidates.push_back(read);
    }
    if (!candidates.empty() && chance(knobs.r_offer)) offer = candidates[rng_() % candidates.size()];
  }
  if (offer != nullptr) {
    next.rvalid = true;
    next.rid = offer->id;
    next.rresp = offer->resp;
    next.rlast = offer->sent + 1 == offer->beats;
    if (offer->resp == kRespOkay) {
      next.rdata = offer->data[offer->sent];
    } else {
      for (auto& byte : next.rdata) byte = static_cast<uint8_t>(rng_());
    }
  }
  r_offered_ = offer;

  // B in AW order per ID
  Transaction* answer = b_offered_;
  if (answer == nullptr) {
    std::vector<Transaction*> candidates;
    bool oldest_write = true;
    for (const auto& entry : transactions_) {
      Transaction* write = entry.get();
      if (!write->write) continue;
      const bool first = oldest_write;
      oldest_write = false;
      if (!knobs.reorder && !first) break;
      if (!write->complete || write->due > cycle) continue;
      bool older_same_id = false;
      for (const auto& other : transactions_) {
        if (other->write && other->id == write->id && other->serial < write->serial) older_same_id = true;
      }
      if (!older_same_id) candidates.push_back(write);
    }
    if (!candidates.empty() && chance(knobs.b_offer)) answer = candidates[rng_() % candidates.size()];
  }
  if (answer != nullptr) {
    next.bvalid = true;
    next.bid = answer->id;
    next.bresp = answer->resp;
  }
  b_offered_ = answer;

  responses_ = next;
  awready_gated_ = false;
  return responses_;
}

bool MemorySlave::gate_awready(bool wvalid) {
  if (!knobs.aw_waits_for_w) return responses_.awready;
  if (!wvalid) responses_.awready = false;
  awready_gated_ = true;
  return responses_.awready;
}

}  // namespace tb
