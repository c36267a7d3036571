// ============================================================================
// ade_model.cpp : transaction-level model of the record engine
// ============================================================================

#include "ade_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace ade {

const char* err_name(int code) {
  static const char* const kNames[] = {"OK",     "NO_KEY", "LOCKED", "LENGTH", "FRAMING",
                                       "HEADER", "AUTH",   "FORMAT", "LZ4",    "ZEROIZED"};
  return (code >= 0 && code <= 9) ? kNames[code] : "?";
}

std::string Completion::str() const {
  char text[128];
  std::snprintf(text, sizeof(text), "%s ctx=%d tag=%d err=%s len=%d", op == kSeal ? "seal" : "open",
                ctx, tag, err_name(err), length);
  return text;
}

Model::Model(const Params& params) : params_(params), contexts_(params.num_ctx) {}

void Model::reset() { contexts_.assign(params_.num_ctx, Context{}); }

// ============================================================================
// Context control
// ============================================================================

void Model::key_load(const KeyLoad& load) {
  if (load.ctx < 0 || load.ctx >= params_.num_ctx) return;
  Context& context = contexts_[load.ctx];
  context.aes256 = load.aes256;
  context.open_only = load.open_only;
  context.key = load.key;
  if (!load.aes256) std::fill(context.key.begin() + 16, context.key.end(), 0);
  context.salt = load.salt;
  context.seq = load.seq;
  context.state = load.open_only ? kLocked : kReady;
}

void Model::zeroize(int ctx) {
  if (ctx < 0 || ctx >= params_.num_ctx) return;
  Context& context = contexts_[ctx];
  const int granule = context.granule_floor;
  context = Context{};
  context.granule_floor = granule;
}

void Model::set_granule_floor(int ctx, int granule) {
  if (ctx < 0 || ctx >= params_.num_ctx) return;
  contexts_[ctx].granule_floor = granule & 3;
}

int Model::ctx_state(int ctx) const { return contexts_.at(ctx).state; }
bool Model::ctx_aes256(int ctx) const { return contexts_.at(ctx).aes256; }
uint64_t Model::ctx_seq(int ctx) const { return contexts_.at(ctx).seq; }
int Model::ctx_granule_floor(int ctx) const { return contexts_.at(ctx).granule_floor; }

// ============================================================================
// Record helpers
// ============================================================================

std::array<uint8_t, 12> Model::make_iv(const std::array<uint8_t, 12>& salt, uint64_t seq) {
  std::array<uint8_t, 12> iv = salt;
  for (int i = 0; i < 8; ++i) iv[4 + i] ^= static_cast<uint8_t>(seq >> (8 * (7 - i)));
  return iv;
}

std::vector<uint8_t> Model::compress(const std::vector<uint8_t>& plaintext, Lz4Stats* stats) const {
  const std::vector<Lz4Sequence> sequences =
      lz4_parse(plaintext.data(), plaintext.size(), params_.hash_log, stats);
  return lz4_encode(plaintext.data(), sequences);
}

std::vector<uint8_t> Model::build_record(int ctx, bool aes256, const uint8_t* key,
                                         const std::array<uint8_t, 12>& salt, uint64_t seq,
                                         const std::vector<uint8_t>& body) const {
  std::vector<uint8_t> record(16 + body.size() + 16, 0);
  const int bucket_code = static_cast<int>(body.size() / 64);
  record[0] = 0x01;
  record[1] = static_cast<uint8_t>(ctx);
  record[2] = static_cast<uint8_t>(bucket_code);
  record[3] = static_cast<uint8_t>(bucket_code >> 8);
  for (int i = 0; i < 8; ++i) record[8 + i] = static_cast<uint8_t>(seq >> (8 * i));

  Aes aes;
  aes.set_key(key, aes256);
  const std::array<uint8_t, 12> iv = make_iv(salt, seq);
  gcm_crypt(aes, iv.data(), body.data(), body.size(), record.data() + 16);
  gcm_tag(aes, iv.data(), record.data(), 16, record.data() + 16, body.size(),
          record.data() + 16 + body.size());
  return record;
}

// ============================================================================
// Seal
// ============================================================================

Outcome Model::seal(const Job& job, const Packet& packet) {
  Outcome outcome;
  outcome.cpl.op = kSeal;
  outcome.cpl.ctx = job.ctx;
  outcome.cpl.tag = job.tag;
  outcome.plaintext = packet.bytes;

  auto fail = [&](int code) {
    outcome.cpl.err = code;
    outcome.cpl.length = 0;
    outcome.error = true;
    outcome.bytes.clear();
    return outcome;
  };

  // Dispatch checks
  if (job.ctx < 0 || job.ctx >= params_.num_ctx || contexts_[job.ctx].state == kEmpty) {
    return fail(kErrNoKey);
  }
  Context& context = contexts_[job.ctx];
  if (context.state == kLocked) return fail(kErrLocked);
  if (job.length > params_.max_record) return fail(kErrLength);

  // Sequence number
  // The last number locks the context and stays visible in CTX_SEQ
  const uint64_t seq = context.seq;
  if (seq == ~uint64_t{0}) {
    context.state = kLocked;
  } else {
    context.seq = seq + 1;
  }

  // Input framing
  if (packet.bad_keep || packet.bytes.size() != static_cast<size_t>(job.length)) {
    return fail(kErrFraming);
  }

  // Payload choice
  const std::vector<uint8_t>& plaintext = packet.bytes;
  const size_t length = plaintext.size();
  std::vector<uint8_t> lz4 = compress(plaintext);
  const bool compressed = lz4.size() < length;
  const std::vector<uint8_t>& payload = compressed ? lz4 : plaintext;

  // Bucket
  const int granule = granule_bytes(std::max(job.granule & 3, context.granule_floor));
  const size_t body_length = 3 + payload.size();
  const int bucket = static_cast<int>((body_length + granule - 1) / granule * granule);

  std::vector<uint8_t> body(bucket, 0);
  body[0] = static_cast<uint8_t>(length);
  body[1] = static_cast<uint8_t>(length >> 8);
  body[2] = compressed ? 0x01 : 0x00;
  std::copy(payload.begin(), payload.end(), body.begin() + 3);

  outcome.bytes = build_record(job.ctx, context.aes256, context.key.data(), context.salt, seq, body);
  outcome.cpl.err = kErrOk;
  outcome.cpl.length = bucket + 32;
  outcome.aes256 = context.aes256;
  outcome.key = context.key;
  outcome.iv = make_iv(context.salt, seq);
  outcome.seq = seq;
  outcome.bucket = bucket;
  outcome.compressed = compressed;
  outcome.lz4_length = lz4.size();
  return outcome;
}

// ============================================================================
// Open
// ============================================================================

Outcome Model::open(const Job& job, const Packet& packet) {
  Outcome outcome;
  outcome.cpl.op = kOpen;
  outcome.cpl.ctx = job.ctx;
  outcome.cpl.tag = job.tag;

  auto fail = [&](int code) {
    outcome.cpl.err = code;
    outcome.cpl.length = 0;
    outcome.error = true;
    outcome.bytes.clear();
    outcome.prefix_min = 0;
    outcome.prefix_max = 0;
    return outcome;
  };

  // Dispatch checks
  if (job.ctx < 0 || job.ctx >= params_.num_ctx || contexts_[job.ctx].state == kEmpty) {
    return fail(kErrNoKey);
  }
  const Context& context = contexts_[job.ctx];
  const int sealed = job.length;
  const int code = (sealed - 32) / 64;
  if (sealed < 96 || (sealed - 32) % 64 != 0 || code > params_.bucket_code_max()) {
    return fail(kErrLength);
  }

  // Header, checked once its two beats have arrived intact and without tlast
  const std::vector<uint8_t>& record = packet.bytes;
  const bool header_intact = record.size() > 16 && !(packet.bad_keep && packet.bad_keep_beat < 2);
  if (header_intact) {
    const int bucket_code = record[2] | (record[3] << 8);
    const bool reserved_zero = record[4] == 0 && record[5] == 0 && record[6] == 0 && record[7] == 0;
    if (record[0] != 0x01 || record[1] != job.ctx || bucket_code == 0 ||
        bucket_code > params_.bucket_code_max() || !reserved_zero ||
        bucket_code * 64 + 32 != sealed) {
      return fail(kErrHeader);
    }
  }

  // Framing
  if (packet.bad_keep || record.size() != static_cast<size_t>(sealed)) return fail(kErrFraming);

  // Tag
  const size_t bucket = static_cast<size_t>(sealed - 32);
  uint64_t seq = 0;
  for (int i = 0; i < 8; ++i) seq |= static_cast<uint64_t>(record[8 + i]) << (8 * i);
  const std::array<uint8_t, 12> iv = make_iv(context.salt, seq);
  Aes aes;
  aes.set_key(context.key.data(), context.aes256);
  uint8_t tag[16];
  gcm_tag(aes, iv.data(), record.data(), 16, record.data() + 16, bucket, tag);
  uint8_t difference = 0;
  for (int i = 0; i < 16; ++i) difference |= tag[i] ^ record[16 + bucket + i];
  if (difference != 0) return fail(kErrAuth);

  std::vector<uint8_t> body(bucket);
  gcm_crypt(aes, iv.data(), record.data() + 16, bucket, body.data());

  // Inner header
  const size_t length = body[0] | (static_cast<size_t>(body[1]) << 8);
  const uint8_t flag = body[2];
  if (flag > 0x01 || length > static_cast<size_t>(params_.max_record) ||
      (flag == 0x00 && length > bucket - 3)) {
    return fail(kErrFormat);
  }

  // Payload
  if (flag == 0x00) {
    outcome.bytes.assign(body.begin() + 3, body.begin() + 3 + length);
  } else {
    const size_t stored = std::min(bucket - 3, static_cast<size_t>(params_.max_record));
    DecodeResult decoded = lz4_decode_checked(body.data() + 3, stored, length, params_.max_record);
    if (decoded.status != DecodeStatus::kOk) {
      // Only whole beats of the bytes produced before the error leave, and
      // never the beat that would hold byte L - 1
      const size_t produced = decoded.prefix_literals;
      const size_t sent = length == 0 ? 0 : std::min(produced, length - 1) / 8 * 8;
      fail(kErrLz4);
      outcome.bytes.assign(decoded.output.begin(), decoded.output.begin() + sent);
      outcome.prefix_min = sent;
      outcome.prefix_max = sent;
      return outcome;
    }
    outcome.bytes = std::move(decoded.output);
  }
  outcome.cpl.err = kErrOk;
  outcome.cpl.length = static_cast<int>(length);
  outcome.plaintext = outcome.bytes;
  return outcome;
}

}  // namespace ade
