// Register header check

#include <cstdint>
#include <cstdio>

#include "../../../sw/dz_tlb_regs.h"

static int checks_passed;
static int checks_failed;

static void expect(const char *name, uint32_t seen, uint32_t wanted) {
  if (seen == wanted) {
    checks_passed++;
  } else {
    checks_failed++;
    std::printf("regs_check: %s is 0x%08X, the specification gives 0x%08X\n", name, seen, wanted);
  }
}

// Check a field's shift and mask against its bit range [high:low]
static void expect_field(const char *name, uint32_t shift, uint32_t mask, int high, int low) {
  uint32_t wanted = (uint32_t)((((uint64_t)1 << (high - low + 1)) - 1) << low);
  char label[96];
  std::snprintf(label, sizeof label, "%s_SHIFT", name);
  expect(label, shift, (uint32_t)low);
  std::snprintf(label, sizeof label, "%s_MASK", name);
  expect(label, mask, wanted);
}

#define EXPECT(name, wanted) expect(#name, (uint32_t)(name), (uint32_t)(wanted))
#define EXPECT_FIELD(field, high, low) \
  expect_field(#field, (uint32_t)(field##_SHIFT), (uint32_t)(field##_MASK), high, low)

// Values typed from the interface specification, section Configuration registers
extern "C" int regs_header_check(int *passed) {
  char label[64];
  checks_passed = 0;
  checks_failed = 0;

  // Offsets
  EXPECT(DZ_TLB_ID_OFFSET, 0x000);
  EXPECT(DZ_TLB_VERSION_OFFSET, 0x004);
  EXPECT(DZ_TLB_BUILD_OFFSET, 0x008);
  EXPECT(DZ_TLB_SIZES_OFFSET, 0x00C);
  EXPECT(DZ_TLB_CTRL_OFFSET, 0x010);
  EXPECT(DZ_TLB_STATUS_OFFSET, 0x014);
  EXPECT(DZ_TLB_PARITY_COUNT_OFFSET, 0x040);
  EXPECT(DZ_TLB_PARITY_LOG_OFFSET, 0x044);
  EXPECT(DZ_TLB_DOMAIN_COUNT, 8);
  for (int c = 0; c < 8; c++) {
    std::snprintf(label, sizeof label, "DZ_TLB_DOMAIN_OFFSET(%d)", c);
    expect(label, DZ_TLB_DOMAIN_OFFSET(c), 0x020 + 4 * c);
  }
  EXPECT(DZ_TLB_COUNTER_COUNT, 7);
  for (int k = 0; k < 7; k++) {
    std::snprintf(label, sizeof label, "DZ_TLB_COUNTER_LO_OFFSET(%d)", k);
    expect(label, DZ_TLB_COUNTER_LO_OFFSET(k), 0x100 + 8 * k);
    std::snprintf(label, sizeof label, "DZ_TLB_COUNTER_HI_OFFSET(%d)", k);
    expect(label, DZ_TLB_COUNTER_HI_OFFSET(k), 0x104 + 8 * k);
  }

  // Reset values
  EXPECT(DZ_TLB_ID_VALUE, 0x445A544C);
  EXPECT(DZ_TLB_VERSION_VALUE, 0x00010000);

  // Fields
  EXPECT_FIELD(DZ_TLB_VERSION_MINOR, 15, 0);
  EXPECT_FIELD(DZ_TLB_VERSION_MAJOR, 31, 16);
  EXPECT_FIELD(DZ_TLB_BUILD_NUM_CORES, 3, 0);
  EXPECT_FIELD(DZ_TLB_BUILD_NUM_SLICES, 7, 4);
  EXPECT_FIELD(DZ_TLB_BUILD_HYP_EN, 8, 8);
  EXPECT_FIELD(DZ_TLB_BUILD_SVADU_EN, 9, 9);
  EXPECT_FIELD(DZ_TLB_BUILD_SVNAPOT_EN, 10, 10);
  EXPECT_FIELD(DZ_TLB_BUILD_PARITY_EN, 11, 11);
  EXPECT_FIELD(DZ_TLB_BUILD_SV39, 12, 12);
  EXPECT_FIELD(DZ_TLB_BUILD_SV48, 13, 13);
  EXPECT_FIELD(DZ_TLB_BUILD_SV57, 14, 14);
  EXPECT_FIELD(DZ_TLB_BUILD_SV39X4, 16, 16);
  EXPECT_FIELD(DZ_TLB_BUILD_SV48X4, 17, 17);
  EXPECT_FIELD(DZ_TLB_BUILD_SV57X4, 18, 18);
  EXPECT_FIELD(DZ_TLB_SIZES_DTLB, 7, 0);
  EXPECT_FIELD(DZ_TLB_SIZES_ITLB, 15, 8);
  EXPECT_FIELD(DZ_TLB_SIZES_SUPERPAGE, 23, 16);
  EXPECT_FIELD(DZ_TLB_SIZES_MSHR, 31, 24);
  EXPECT_FIELD(DZ_TLB_CTRL_COUNT_EN, 0, 0);
  EXPECT_FIELD(DZ_TLB_CTRL_COUNT_CLEAR, 1, 1);
  EXPECT_FIELD(DZ_TLB_STATUS_FENCE_BUSY, 0, 0);
  EXPECT_FIELD(DZ_TLB_STATUS_SWEEP_ACTIVE, 7, 4);
  EXPECT_FIELD(DZ_TLB_DOMAIN, 2, 0);
  EXPECT_FIELD(DZ_TLB_PARITY_LOG_SET, 7, 0);
  EXPECT_FIELD(DZ_TLB_PARITY_LOG_WAY, 9, 8);
  EXPECT_FIELD(DZ_TLB_PARITY_LOG_SLICE, 13, 12);
  EXPECT_FIELD(DZ_TLB_PARITY_LOG_VALID, 31, 31);

  // Counter indices
  EXPECT(DZ_TLB_COUNTER_LOOKUPS, 0);
  EXPECT(DZ_TLB_COUNTER_HITS, 1);
  EXPECT(DZ_TLB_COUNTER_WALKS, 2);
  EXPECT(DZ_TLB_COUNTER_PTE_READS, 3);
  EXPECT(DZ_TLB_COUNTER_AD_RETRIES, 4);
  EXPECT(DZ_TLB_COUNTER_FENCES, 5);
  EXPECT(DZ_TLB_COUNTER_SWEEPS, 6);

  // Field access on a known value
  EXPECT(DZ_TLB_FIELD_GET(0x00010000u, DZ_TLB_VERSION_MAJOR), 1);
  EXPECT(DZ_TLB_FIELD_SET(5u, DZ_TLB_BUILD_NUM_SLICES), 0x50);

  *passed = checks_passed;
  return checks_failed;
}
