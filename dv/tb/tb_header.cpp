// Software register header against the block and the reference model
#include "tb_header.h"

#include <string>

#include "mct_model.h"
#include "mct_regs.h"
#include "tb_util.h"

namespace tb {

namespace {

uint32_t field(uint32_t word, uint32_t mask, unsigned shift) { return (word & mask) >> shift; }

uint32_t place(uint32_t value, uint32_t mask, unsigned shift) { return (value << shift) & mask; }

void expect_equal(const std::string& what, uint32_t seen, uint32_t expected) {
  if (seen != expected) checks.fail("header: " + what + " is " + hex(seen) + ", expected " + hex(expected));
}

// Every address the header names must answer without PSLVERR
uint32_t read_named(Env& env, const char* name, uint32_t address) {
  ApbResult result = env.apb_read(address);
  if (result.error) checks.fail(std::string("header: read of ") + name + " at " + hex(address) + " gave PSLVERR");
  return result.data;
}

void write_named(Env& env, const char* name, uint32_t address, uint32_t data) {
  ApbResult result = env.apb_write(address, data);
  if (result.error) checks.fail(std::string("header: write of ") + name + " at " + hex(address) + " gave PSLVERR");
}

void check_globals(Env& env) {
  expect_equal("ID", read_named(env, "ID", MCT_ID), MCT_ID_VALUE);
  uint32_t version = read_named(env, "VERSION", MCT_VERSION);
  expect_equal("VERSION", version, MCT_VERSION_VALUE);
  expect_equal("VERSION.major", field(version, MCT_VERSION_MAJOR_MASK, MCT_VERSION_MAJOR_SHIFT), 1);

  uint32_t build = read_named(env, "BUILD", MCT_BUILD);
  expect_equal("BUILD.engines", field(build, MCT_BUILD_ENGINES_MASK, MCT_BUILD_ENGINES_SHIFT), env.build.num_siso);
  expect_equal("BUILD.queues", field(build, MCT_BUILD_QUEUES_MASK, MCT_BUILD_QUEUES_SHIFT), env.build.num_queues);
  expect_equal("BUILD.axi_bits", field(build, MCT_BUILD_AXI_BITS_MASK, MCT_BUILD_AXI_BITS_SHIFT), env.build.axi_bits);

  uint32_t status = read_named(env, "STATUS", MCT_STATUS);
  expect_equal("STATUS.quiescent", status & MCT_STATUS_QUIESCENT, MCT_STATUS_QUIESCENT);
  expect_equal("STATUS.error", status & MCT_STATUS_ERROR, 0);
  expect_equal("ERROR", read_named(env, "ERROR", MCT_ERROR), 0);
  expect_equal("IRQ_STATUS", read_named(env, "IRQ_STATUS", MCT_IRQ_STATUS), 0);

  // Interrupt enables, one per queue and the error bit
  uint32_t enables = MCT_IRQ_ERROR;
  for (unsigned q = 0; q < env.build.num_queues; q++) enables |= MCT_IRQ_QUEUE(q);
  write_named(env, "IRQ_ENABLE", MCT_IRQ_ENABLE, enables);
  expect_equal("IRQ_ENABLE", read_named(env, "IRQ_ENABLE", MCT_IRQ_ENABLE), enables);
  write_named(env, "IRQ_ENABLE", MCT_IRQ_ENABLE, 0);

  // Polynomials are 24 bits, staged until APPLY
  expect_equal("CRC_POLY1", read_named(env, "CRC_POLY1", MCT_CRC_POLY1), MCT_CRC_POLY1_DEFAULT);
  expect_equal("CRC_POLY2", read_named(env, "CRC_POLY2", MCT_CRC_POLY2), MCT_CRC_POLY2_DEFAULT);
  write_named(env, "CRC_POLY1", MCT_CRC_POLY1, 0xFFFFFFFFu);
  expect_equal("CRC_POLY1 after writing ones", read_named(env, "CRC_POLY1", MCT_CRC_POLY1), MCT_CRC_POLY_MASK);
  expect_equal("LIVE_CRC_POLY1 before APPLY", read_named(env, "LIVE_CRC_POLY1", MCT_LIVE_CRC_POLY1),
               MCT_CRC_POLY1_DEFAULT);
  write_named(env, "CRC_POLY1", MCT_CRC_POLY1, MCT_CRC_POLY1_DEFAULT);
  expect_equal("LIVE_CRC_POLY2", read_named(env, "LIVE_CRC_POLY2", MCT_LIVE_CRC_POLY2), MCT_CRC_POLY2_DEFAULT);
  expect_equal("APPLY read", read_named(env, "APPLY", MCT_APPLY), 0);

  // Column permutation fields
  for (unsigned n = 0; n < MCT_COLPERM_REGS; n++) {
    uint32_t staged = read_named(env, "COLPERM", MCT_COLPERM(n));
    uint32_t live = read_named(env, "LIVE_COLPERM", MCT_LIVE_COLPERM(n));
    for (unsigned i = 0; i < 4; i++) {
      uint32_t expected = mct::kLteColumnPermutation[4 * n + i];
      std::string where = "(" + std::to_string(n) + ") entry " + std::to_string(i);
      expect_equal("COLPERM" + where, field(staged, MCT_COLPERM_MASK(i), MCT_COLPERM_SHIFT(i)), expected);
      expect_equal("LIVE_COLPERM" + where, field(live, MCT_COLPERM_MASK(i), MCT_COLPERM_SHIFT(i)), expected);
    }
  }

  // Fence and performance registers
  expect_equal("FENCE_SET read", read_named(env, "FENCE_SET", MCT_FENCE_SET), 0);
  expect_equal("FENCE_CLEAR read", read_named(env, "FENCE_CLEAR", MCT_FENCE_CLEAR), 0);
  expect_equal("FENCE_MASK", read_named(env, "FENCE_MASK", MCT_FENCE_MASK), 0);
  expect_equal("FENCE_ACK", read_named(env, "FENCE_ACK", MCT_FENCE_ACK), 0);
  expect_equal("PERF_CTRL read", read_named(env, "PERF_CTRL", MCT_PERF_CTRL), 0);
  read_named(env, "PERF_CYCLES", MCT_PERF_CYCLES);
  expect_equal("PERF_BUSY", read_named(env, "PERF_BUSY", MCT_PERF_BUSY), 0);
  expect_equal("PERF_BLOCKS", read_named(env, "PERF_BLOCKS", MCT_PERF_BLOCKS), 0);
  expect_equal("PERF_IDLE_READY", read_named(env, "PERF_IDLE_READY", MCT_PERF_IDLE_READY), 0);
  expect_equal("PERF_IDLE_NOT_READY", read_named(env, "PERF_IDLE_NOT_READY", MCT_PERF_IDLE_NOT_READY), 0);
  expect_equal("PERF_IDLE_MAX", read_named(env, "PERF_IDLE_MAX", MCT_PERF_IDLE_MAX), 0);
  expect_equal("PERF_ENGINE_BUSY", read_named(env, "PERF_ENGINE_BUSY", MCT_PERF_ENGINE_BUSY), 0);
  expect_equal("PERF_RUNNING_MAX", read_named(env, "PERF_RUNNING_MAX", MCT_PERF_RUNNING_MAX), 0);
  expect_equal("PERF_DRAIN_WAIT", read_named(env, "PERF_DRAIN_WAIT", MCT_PERF_DRAIN_WAIT), 0);
}

void check_queue(Env& env, unsigned q) {
  const uint32_t base = MCT_QUEUE(q);
  const std::string name = "queue " + std::to_string(q) + " ";

  uint32_t ctrl = read_named(env, "Q_CTRL", base + MCT_Q_CTRL);
  expect_equal(name + "Q_CTRL", ctrl, MCT_Q_CTRL_RESET);
  expect_equal(name + "Q_CTRL.weight", field(ctrl, MCT_Q_CTRL_WEIGHT_MASK, MCT_Q_CTRL_WEIGHT_SHIFT), 1);
  expect_equal(name + "Q_CMD read", read_named(env, "Q_CMD", base + MCT_Q_CMD), 0);
  uint32_t status = read_named(env, "Q_STATUS", base + MCT_Q_STATUS);
  expect_equal(name + "Q_STATUS", status, MCT_Q_STATUS_RESET);
  expect_equal(name + "Q_STATUS.drained", status & MCT_Q_STATUS_DRAINED, MCT_Q_STATUS_DRAINED);

  // Ring registers take only their fields while the queue is drained
  const uint32_t ring_words[][2] = {{MCT_SQ_BASE_LO, MCT_SQ_BASE_LO_MASK}, {MCT_SQ_BASE_HI, MCT_RING_BASE_HI_MASK},
                                    {MCT_CQ_BASE_LO, MCT_CQ_BASE_LO_MASK}, {MCT_CQ_BASE_HI, MCT_RING_BASE_HI_MASK}};
  for (const auto& ring : ring_words) {
    write_named(env, "ring base", base + ring[0], 0xFFFFFFFFu);
    expect_equal(name + "ring base at " + hex(base + ring[0]), read_named(env, "ring base", base + ring[0]), ring[1]);
    write_named(env, "ring base", base + ring[0], 0);
  }
  for (uint32_t offset : {MCT_SQ_SIZE, MCT_CQ_SIZE}) {
    write_named(env, "ring size", base + offset, MCT_RING_SIZE_LOG2_MAX);
    expect_equal(name + "ring size at " + hex(base + offset), read_named(env, "ring size", base + offset),
                 MCT_RING_SIZE_LOG2_MAX & MCT_RING_SIZE_MASK);
    write_named(env, "ring size", base + offset, 0);
  }
  for (uint32_t offset : {MCT_SQ_TAIL, MCT_SQ_HEAD, MCT_CQ_TAIL, MCT_CQ_HEAD}) {
    uint32_t index = read_named(env, "ring index", base + offset);
    expect_equal(name + "ring index at " + hex(base + offset), index & ~MCT_RING_INDEX_MASK, 0);
  }

  // Weight, pause and coalescing fields
  uint32_t weight = place(7, MCT_Q_CTRL_WEIGHT_MASK, MCT_Q_CTRL_WEIGHT_SHIFT);
  write_named(env, "Q_CTRL", base + MCT_Q_CTRL, weight | MCT_Q_CTRL_PAUSE);
  ctrl = read_named(env, "Q_CTRL", base + MCT_Q_CTRL);
  expect_equal(name + "Q_CTRL.weight written", field(ctrl, MCT_Q_CTRL_WEIGHT_MASK, MCT_Q_CTRL_WEIGHT_SHIFT), 7);
  expect_equal(name + "Q_CTRL.pause written", ctrl & MCT_Q_CTRL_PAUSE, MCT_Q_CTRL_PAUSE);
  expect_equal(name + "Q_CTRL.enable", ctrl & MCT_Q_CTRL_ENABLE, 0);
  write_named(env, "Q_CTRL", base + MCT_Q_CTRL, MCT_Q_CTRL_RESET);

  uint32_t coalesce = read_named(env, "IRQ_COALESCE", base + MCT_IRQ_COALESCE);
  expect_equal(name + "IRQ_COALESCE", coalesce, MCT_IRQ_COALESCE_RESET);
  uint32_t wanted = place(5, MCT_IRQ_COALESCE_COUNT_MASK, MCT_IRQ_COALESCE_COUNT_SHIFT) |
                    place(0x1234, MCT_IRQ_COALESCE_TIMER_MASK, MCT_IRQ_COALESCE_TIMER_SHIFT);
  write_named(env, "IRQ_COALESCE", base + MCT_IRQ_COALESCE, wanted);
  expect_equal(name + "IRQ_COALESCE written", read_named(env, "IRQ_COALESCE", base + MCT_IRQ_COALESCE), wanted);
  write_named(env, "IRQ_COALESCE", base + MCT_IRQ_COALESCE, MCT_IRQ_COALESCE_RESET);

  expect_equal(name + "STAT_DONE", read_named(env, "STAT_DONE", base + MCT_STAT_DONE), 0);
  expect_equal(name + "STAT_ERROR", read_named(env, "STAT_ERROR", base + MCT_STAT_ERROR), 0);

  // Statistics block, read after a snapshot
  const uint32_t qstat = MCT_QSTAT(q);
  write_named(env, "QSTAT_CTRL", qstat + MCT_QSTAT_CTRL, MCT_QSTAT_CTRL_SNAPSHOT | MCT_QSTAT_CTRL_CLEAR);
  expect_equal(name + "QSTAT_CTRL read", read_named(env, "QSTAT_CTRL", qstat + MCT_QSTAT_CTRL), 0);
  for (uint32_t offset : {MCT_QSTAT_OK, MCT_QSTAT_CRC_FAIL, MCT_QSTAT_INVALID, MCT_QSTAT_FETCH_ERROR,
                          MCT_QSTAT_DMA_ERROR, MCT_QSTAT_ABORTED, MCT_QSTAT_FLUSHED, MCT_QSTAT_BITS_LO, MCT_QSTAT_BITS_HI,
                          MCT_QSTAT_ITERATIONS, MCT_QSTAT_EARLY_STOP}) {
    expect_equal(name + "QSTAT word at " + hex(qstat + offset), read_named(env, "QSTAT", qstat + offset), 0);
  }
}

// Descriptor words built with the header's fields, as a driver would
mct::DescriptorWords header_descriptor(const mct::Job& job) {
  mct::DescriptorWords words{};
  words[0] = place(job.op, MCT_DESC_W0_OP_MASK, MCT_DESC_W0_OP_SHIFT) |
             place(job.algo, MCT_DESC_W0_ALGO_MASK, MCT_DESC_W0_ALGO_SHIFT) |
             place(job.crc, MCT_DESC_W0_CRC_MASK, MCT_DESC_W0_CRC_SHIFT) |
             place(job.stop, MCT_DESC_W0_STOP_MASK, MCT_DESC_W0_STOP_SHIFT) |
             place(job.harq, MCT_DESC_W0_HARQ_MASK, MCT_DESC_W0_HARQ_SHIFT) |
             place(job.rv, MCT_DESC_W0_RV_MASK, MCT_DESC_W0_RV_SHIFT) |
             place(job.tag, MCT_DESC_W0_TAG_MASK, MCT_DESC_W0_TAG_SHIFT);
  words[1] = place(job.k, MCT_DESC_W1_K_MASK, MCT_DESC_W1_K_SHIFT) |
             place(job.filler, MCT_DESC_W1_FILLER_MASK, MCT_DESC_W1_FILLER_SHIFT);
  words[2] = place(job.f1, MCT_DESC_W2_F1_MASK, MCT_DESC_W2_F1_SHIFT) |
             place(job.f2, MCT_DESC_W2_F2_MASK, MCT_DESC_W2_F2_SHIFT);
  words[3] = place(job.e, MCT_DESC_W3_E_MASK, MCT_DESC_W3_E_SHIFT);
  words[4] = place(job.ncb, MCT_DESC_W4_NCB_MASK, MCT_DESC_W4_NCB_SHIFT) |
             place(job.scale, MCT_DESC_W4_SCALE_MASK, MCT_DESC_W4_SCALE_SHIFT) |
             place(job.it_min, MCT_DESC_W4_IT_MIN_MASK, MCT_DESC_W4_IT_MIN_SHIFT) |
             place(job.it_max, MCT_DESC_W4_IT_MAX_MASK, MCT_DESC_W4_IT_MAX_SHIFT);
  const std::pair<unsigned, uint64_t> addresses[] = {{MCT_DESC_IN_WORD, job.in_addr},
                                                     {MCT_DESC_HARQ_IN_WORD, job.harq_in_addr},
                                                     {MCT_DESC_HARQ_OUT_WORD, job.harq_out_addr},
                                                     {MCT_DESC_OUT_WORD, job.out_addr}};
  for (const auto& [word, address] : addresses) {
    words[word] = static_cast<uint32_t>(address);
    words[word + 1] = static_cast<uint32_t>(address >> 32) & MCT_DESC_ADDR_HI_MASK;
  }
  return words;
}

// Random fields inside each of the header's masks
void check_layouts() {
  static_assert(MCT_DESC_BYTES == 4 * MCT_DESC_WORDS, "descriptor size");
  static_assert(MCT_CPL_BYTES == 4 * MCT_CPL_WORDS, "completion size");
  static_assert(sizeof(mct_desc) == MCT_DESC_BYTES, "descriptor struct");
  static_assert(sizeof(mct_cpl) == MCT_CPL_BYTES, "completion struct");
  static_assert(+MCT_CPL_OK == +mct::kStatusOk && +MCT_CPL_INVALID == +mct::kStatusInvalid &&
                    +MCT_CPL_ABORTED == +mct::kStatusAborted && +MCT_CPL_FLUSHED == +mct::kStatusFlushed &&
                    +MCT_CPL_DMA_ERROR == +mct::kStatusDmaError && +MCT_CPL_FETCH_ERROR == +mct::kStatusFetchError,
                "status codes");
  static_assert(+MCT_RSN_OP == +mct::kReasonOp && +MCT_RSN_K_RANGE == +mct::kReasonKRange &&
                    +MCT_RSN_F1_EVEN == +mct::kReasonF1Even && +MCT_RSN_F2_ODD == +mct::kReasonF2Odd &&
                    +MCT_RSN_F_RANGE == +mct::kReasonFRange && +MCT_RSN_QPP_NOT_PERM == +mct::kReasonQppNotPerm &&
                    +MCT_RSN_E_BELOW_K == +mct::kReasonEBelowK && +MCT_RSN_RESERVED == +mct::kReasonReserved &&
                    +MCT_RSN_FILLER == +mct::kReasonFiller && +MCT_RSN_NCB == +mct::kReasonNcb &&
                    +MCT_RSN_ITER == +mct::kReasonIter && +MCT_RSN_SCALE == +mct::kReasonScale &&
                    +MCT_RSN_ALIGN == +mct::kReasonAlign,
                "reason codes");
  static_assert(+MCT_OP_ENCODE == +mct::kOpEncode && +MCT_ALGO_LOGMAP == +mct::kAlgoLogMap &&
                    +MCT_CRC_SEL_POLY2 == +mct::kCrcPoly2 && +MCT_STOP_EITHER == +mct::kStopEither &&
                    +MCT_HARQ_COMBINE == +mct::kHarqCombine,
                "field encodings");

  mct::Rng rng(0x4D435444);
  auto draw = [&](uint32_t mask, unsigned shift) { return static_cast<unsigned>((rng.next() & mask) >> shift); };
  for (unsigned trial = 0; trial < 1000; trial++) {
    mct::Job job;
    job.op = draw(MCT_DESC_W0_OP_MASK, MCT_DESC_W0_OP_SHIFT);
    job.algo = draw(MCT_DESC_W0_ALGO_MASK, MCT_DESC_W0_ALGO_SHIFT);
    job.crc = draw(MCT_DESC_W0_CRC_MASK, MCT_DESC_W0_CRC_SHIFT);
    job.stop = draw(MCT_DESC_W0_STOP_MASK, MCT_DESC_W0_STOP_SHIFT);
    job.harq = draw(MCT_DESC_W0_HARQ_MASK, MCT_DESC_W0_HARQ_SHIFT);
    job.rv = draw(MCT_DESC_W0_RV_MASK, MCT_DESC_W0_RV_SHIFT);
    job.tag = draw(MCT_DESC_W0_TAG_MASK, MCT_DESC_W0_TAG_SHIFT);
    job.k = draw(MCT_DESC_W1_K_MASK, MCT_DESC_W1_K_SHIFT);
    job.filler = draw(MCT_DESC_W1_FILLER_MASK, MCT_DESC_W1_FILLER_SHIFT);
    job.f1 = draw(MCT_DESC_W2_F1_MASK, MCT_DESC_W2_F1_SHIFT);
    job.f2 = draw(MCT_DESC_W2_F2_MASK, MCT_DESC_W2_F2_SHIFT);
    job.e = draw(MCT_DESC_W3_E_MASK, MCT_DESC_W3_E_SHIFT);
    job.ncb = draw(MCT_DESC_W4_NCB_MASK, MCT_DESC_W4_NCB_SHIFT);
    job.scale = draw(MCT_DESC_W4_SCALE_MASK, MCT_DESC_W4_SCALE_SHIFT);
    job.it_min = draw(MCT_DESC_W4_IT_MIN_MASK, MCT_DESC_W4_IT_MIN_SHIFT);
    job.it_max = draw(MCT_DESC_W4_IT_MAX_MASK, MCT_DESC_W4_IT_MAX_SHIFT);
    job.in_addr = rng.next() & 0xFFFFFFFFC0ull;
    job.harq_in_addr = rng.next() & 0xFFFFFFFFC0ull;
    job.harq_out_addr = rng.next() & 0xFFFFFFFFC0ull;
    job.out_addr = rng.next() & 0xFFFFFFFFC0ull;
    mct::DescriptorWords header = header_descriptor(job);
    mct::DescriptorWords model = mct::pack_descriptor(job);
    for (unsigned word = 0; word < MCT_DESC_WORDS; word++) {
      if (header[word] != model[word]) {
        checks.fail("header: descriptor word " + std::to_string(word) + " is " + hex(header[word]) +
                    " by the header and " + hex(model[word]) + " by the model");
        return;
      }
    }

    mct::Expected expected;
    expected.status = draw(MCT_CPL_W0_STATUS_MASK, MCT_CPL_W0_STATUS_SHIFT) % 6;
    expected.reason = draw(MCT_CPL_W0_REASON_MASK, MCT_CPL_W0_REASON_SHIFT);
    expected.tag = draw(MCT_CPL_W0_TAG_MASK, MCT_CPL_W0_TAG_SHIFT);
    expected.iterations = draw(MCT_CPL_W1_ITER_MASK, MCT_CPL_W1_ITER_SHIFT);
    expected.crc_pass = rng.next() & 1;
    expected.crc_checked = rng.next() & 1;
    expected.harq_partial = rng.next() & 1;
    expected.early_stop = rng.next() & 1;
    expected.encode = rng.next() & 1;
    expected.k = draw(MCT_CPL_W2_K_MASK, MCT_CPL_W2_K_SHIFT);
    unsigned slot = draw(MCT_CPL_W1_SQ_INDEX_MASK, MCT_CPL_W1_SQ_INDEX_SHIFT);
    std::array<uint32_t, 4> words = mct::pack_completion(expected, slot);
    uint32_t flags = (expected.crc_pass ? MCT_CPL_W1_CRC_PASS : 0) |
                     (expected.crc_checked ? MCT_CPL_W1_CRC_CHECKED : 0) |
                     (expected.harq_partial ? MCT_CPL_W1_HARQ_PARTIAL : 0) |
                     (expected.early_stop ? MCT_CPL_W1_EARLY_STOP : 0) | (expected.encode ? MCT_CPL_W1_ENCODE : 0);
    uint32_t header_words[2] = {place(expected.status, MCT_CPL_W0_STATUS_MASK, MCT_CPL_W0_STATUS_SHIFT) |
                                    place(expected.reason, MCT_CPL_W0_REASON_MASK, MCT_CPL_W0_REASON_SHIFT) |
                                    place(expected.tag, MCT_CPL_W0_TAG_MASK, MCT_CPL_W0_TAG_SHIFT),
                                place(slot, MCT_CPL_W1_SQ_INDEX_MASK, MCT_CPL_W1_SQ_INDEX_SHIFT) |
                                    place(expected.iterations, MCT_CPL_W1_ITER_MASK, MCT_CPL_W1_ITER_SHIFT) | flags};
    if (words[0] != header_words[0] || words[1] != header_words[1] ||
        words[2] != place(expected.k, MCT_CPL_W2_K_MASK, MCT_CPL_W2_K_SHIFT) || words[3] != 0) {
      checks.fail("header: completion words " + hex(header_words[0]) + " " + hex(header_words[1]) +
                  " by the header and " + hex(words[0]) + " " + hex(words[1]) + " by the model");
      return;
    }
  }
}

}  // namespace

void HeaderCheck::registers(Env& env) {
  check_globals(env);
  for (unsigned q = 0; q < env.build.num_queues; q++) check_queue(env, q);
  ApbResult beyond = env.apb_read(MCT_QSTAT(env.build.num_queues));
  if (env.build.num_queues < 8 && !beyond.error) checks.fail("header: a statistics block past the last queue answered");
  check_layouts();
}

// Each record the block writes, read with the header's fields, against the model
void HeaderCheck::watch_records(Env& env) {
  auto previous = env.on_completion;
  env.on_completion = [this, previous](unsigned q, const PendingJob& job, const uint32_t record[4]) {
    if (previous) previous(q, job, record);
    if (job.kind != Expect::kModel || job.stopped != Stopped::kNo) return;
    records++;
    const mct::Expected& expected = job.expected;
    const std::string who = "header: record of tag " + std::to_string(job.job.tag) + " ";
    expect_equal(who + "status", field(record[0], MCT_CPL_W0_STATUS_MASK, MCT_CPL_W0_STATUS_SHIFT), expected.status);
    expect_equal(who + "reason", field(record[0], MCT_CPL_W0_REASON_MASK, MCT_CPL_W0_REASON_SHIFT), expected.reason);
    expect_equal(who + "tag", field(record[0], MCT_CPL_W0_TAG_MASK, MCT_CPL_W0_TAG_SHIFT), job.job.tag);
    expect_equal(who + "sq index", field(record[1], MCT_CPL_W1_SQ_INDEX_MASK, MCT_CPL_W1_SQ_INDEX_SHIFT), job.slot);
    expect_equal(who + "iterations", field(record[1], MCT_CPL_W1_ITER_MASK, MCT_CPL_W1_ITER_SHIFT),
                 expected.iterations);
    expect_equal(who + "crc_pass", (record[1] & MCT_CPL_W1_CRC_PASS) != 0, expected.crc_pass);
    expect_equal(who + "crc_checked", (record[1] & MCT_CPL_W1_CRC_CHECKED) != 0, expected.crc_checked);
    expect_equal(who + "early_stop", (record[1] & MCT_CPL_W1_EARLY_STOP) != 0, expected.early_stop);
    expect_equal(who + "encode", (record[1] & MCT_CPL_W1_ENCODE) != 0, expected.encode);
    expect_equal(who + "K", field(record[2], MCT_CPL_W2_K_MASK, MCT_CPL_W2_K_SHIFT), job.job.k & MCT_CPL_W2_K_MASK);
  };
}

}  // namespace tb
