// Query loop over operator functions

#include "stamp.h"

#ifndef SEED
#define SEED 1
#endif

#define COLUMNS 8
#define ROWS 64
#define OPERATORS 256
#define QUERIES 16
#define QUERY_OPS_MAX 48
#define ROWS_PER_QUERY 1
#define SCHEDULE 10
#define REQUESTS 60

struct row {
  uint64_t col[COLUMNS];
};

static struct row table[ROWS];
static uint8_t plan[QUERIES][QUERY_OPS_MAX];
static uint8_t plan_length[QUERIES];
static uint64_t ticks;
volatile uint64_t sink;

// Timer and bookkeeping services that interrupt the queries now and then
#define SERVICE(n)                                                  \
  NOINLINE static uint64_t service_##n(uint64_t value) {            \
    for (int i = 0; i < 4; i++) {                                   \
      value = rotate(value * 0x2545f4914f6cdd1dULL, 0x##n + i) ^ i; \
      if (value & (1ULL << (0x##n + 7))) value += ticks;            \
    }                                                               \
    return value;                                                   \
  }
STAMP16(SERVICE, 0)

typedef uint64_t (*service_fn)(uint64_t);
#define SERVICE_ENTRY(n) service_##n,
static const service_fn services[16] = {STAMP16(SERVICE_ENTRY, 0)};

// Rarely taken filter path shared by the operators
NOINLINE static uint64_t filter_rare(uint64_t a, uint64_t b) {
  for (int i = 0; i < 6; i++) a = rotate(a + b * (uint64_t)(i + 3), i * 9 + 1) ^ b;
  return a;
}

// Each operator is one step of a query pipeline over a row
#define STEP(n, s)                                                                        \
  a = rotate(a * (key | 1), (0x##n + (s) * 7) % 61 + 1) + row->col[(0x##n + (s)) & 7];    \
  if ((a >> ((s) + 3)) & 1)                                                               \
    b ^= a + (0x##n << (s));                                                              \
  else                                                                                    \
    b += rotate(a, (s) + 11);                                                             \
  b = b * 0x100000001b3ULL + (0x##n ^ (s));

#define OPERATOR(n)                                                          \
  NOINLINE static uint64_t op_##n(const struct row *row, uint64_t acc) {     \
    const uint64_t key = 0x##n##ULL * 0x9e3779b97f4a7c15ULL + 1;             \
    uint64_t a = acc ^ row->col[0x##n & 7];                                  \
    uint64_t b = row->col[(0x##n >> 3) & 7] + key;                           \
    STEP(n, 0) STEP(n, 1) STEP(n, 2) STEP(n, 3) STEP(n, 4) STEP(n, 5)       \
    STEP(n, 6) STEP(n, 7) STEP(n, 8) STEP(n, 9) STEP(n, 10) STEP(n, 11)     \
    if ((a & 0x3f) == (0x##n & 0x3f)) a = filter_rare(a, b);                 \
    return a ^ rotate(b, 0x##n % 29);                                        \
  }
STAMP256(OPERATOR)

typedef uint64_t (*operator_fn)(const struct row *, uint64_t);
#define OPERATOR_ENTRY(n) op_##n,
static const operator_fn operators[OPERATORS] = {STAMP256(OPERATOR_ENTRY)};

// Make the table and the query plans from the seed
NOINLINE static void build(uint64_t *state) {
  for (int r = 0; r < ROWS; r++) {
    for (int c = 0; c < COLUMNS; c++) table[r].col[c] = next_random(state);
  }
  for (int q = 0; q < QUERIES; q++) {
    int length = 16 + (int)(next_random(state) % (QUERY_OPS_MAX - 16));
    int first = (int)(next_random(state) % OPERATORS);
    plan_length[q] = (uint8_t)length;
    for (int i = 0; i < length; i++) {
      // Queries share runs of operators, as plans share scans and joins
      plan[q][i] = (next_random(state) & 3) ? (uint8_t)(first + i * 3)
                                            : (uint8_t)(next_random(state) % OPERATORS);
    }
  }
}

// Run one query over a few rows, one operator at a time as a vectorized engine does
NOINLINE static uint64_t run_query(int query, int first_row) {
  uint64_t acc[ROWS_PER_QUERY];
  uint64_t total = 0;
  for (int r = 0; r < ROWS_PER_QUERY; r++) acc[r] = (uint64_t)(query + r);
  for (int i = 0; i < plan_length[query]; i++) {
    operator_fn step = operators[plan[query][i]];
    for (int r = 0; r < ROWS_PER_QUERY; r++) acc[r] = step(&table[(first_row + r) % ROWS], acc[r]);
    ticks++;
    if ((ticks & 15) == 0) acc[0] ^= services[(ticks >> 4) & 15](acc[0]);
  }
  for (int r = 0; r < ROWS_PER_QUERY; r++) total += acc[r];
  return total;
}

int main(void) {
  uint64_t state = 0x9e3779b97f4a7c15ULL * (SEED + 1);
  uint64_t total = 0;
  int schedule[SCHEDULE];
  build(&state);
  for (int i = 0; i < SCHEDULE; i++) schedule[i] = (int)(next_random(&state) % QUERIES);

  // Mostly the same schedule of queries, sometimes another query
  for (int request = 0; request < REQUESTS; request++) {
    int query = schedule[request % SCHEDULE];
    if (next_random(&state) % 8 == 0) query = (int)(next_random(&state) % QUERIES);
    total += run_query(query, (int)(next_random(&state) % ROWS));
  }
  sink = total;
  return 0;
}
