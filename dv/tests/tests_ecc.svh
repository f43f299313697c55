`include "ecc/ecc_common.svh"
`include "ecc/host_cases.svh"
`include "ecc/rmw_cases.svh"
`include "ecc/capture_cases.svh"
`include "ecc/target_cases.svh"

  `EPH_TEST(ecc_registers)
  `EPH_TEST(ecc_host_corrected)
  `EPH_TEST(ecc_host_uncorrectable)
  `EPH_TEST(ecc_double_detect)
  `EPH_TEST(ecc_check_disabled)
  `EPH_TEST(ecc_inject)
  `EPH_TEST(ecc_rmw_outcomes)
  `EPH_TEST(ecc_poison_flip)
  `EPH_TEST(ecc_rmw_behind_write)
  `EPH_TEST(ecc_rmw_younger_waits)
  `EPH_TEST(ecc_rmw_max)
  `EPH_TEST(ecc_final_half)
  `EPH_TEST(ecc_arm_size)
  `EPH_TEST(ecc_zero_loss)
