#pragma once

#include <cstdio>

extern int g_failures;
extern int g_checks;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    ++g_checks;                                           \
    if (!(cond)) {                                        \
      ++g_failures;                                       \
      std::printf("FAIL %s:%d ", __func__, __LINE__);     \
      std::printf(__VA_ARGS__);                           \
      std::printf("\n");                                  \
    }                                                     \
  } while (0)

// ADMM, ZF AND DOWNLINK
void test_admm_record();
void test_tile_op();
void test_admm_iterations();
void test_admm_jobs();
void test_auto();
void test_zf();
void test_dl_apply();
void test_dlout();
void test_job_settings();

// HOST PAGE AND ARBITRATION
void test_ring_need();
void test_host_check();
void test_host_egress_busy();
void test_arbiter_traces();
void test_arbiter_random();
void test_reserved_share();
void test_wait_bound();
void test_ring_bound();
void test_wait_simulation();
void test_ring_simulation();

// DRAIN TURN
void test_drain_term();
void test_drain_requirement();
void test_drain_bounds();
void test_drain_ring();
void test_drain_simulation();
void test_drain_ring_simulation();
void test_tile_shadow_sets();
void lone_admm_table();
