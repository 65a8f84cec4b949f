// Bytecode interpreter

#include "stamp.h"

#ifndef SEED
#define SEED 1
#endif

#define OPCODES 256
#define SCRIPTS 8
#define SCRIPT_MAX 160
#define REGISTERS 16
#define RUNS 16

struct machine {
  uint64_t reg[REGISTERS];
  uint64_t steps;
};

static uint8_t script[SCRIPTS][SCRIPT_MAX];
static uint8_t script_length[SCRIPTS];
volatile uint64_t sink;

// Runtime helpers: allocation, boxing and the slow path of the arithmetic
#define HELPER(n)                                                        \
  NOINLINE static uint64_t helper_##n(uint64_t value) {                  \
    for (int i = 0; i < 3; i++) {                                        \
      value = rotate(value ^ (0x##n##ULL << i), 0x##n + i * 11) * 0x9fb21c651e98df25ULL; \
      if ((value >> 40) & 1) value += 0x##n;                             \
    }                                                                    \
    return value;                                                        \
  }
STAMP16(HELPER, 0)
STAMP16(HELPER, 1)

typedef uint64_t (*helper_fn)(uint64_t);
#define HELPER_ENTRY(n) helper_##n,
static const helper_fn helpers[32] = {STAMP16(HELPER_ENTRY, 0) STAMP16(HELPER_ENTRY, 1)};

// One handler per opcode, operands taken from the opcode's own fields
#define PART(n, s)                                                                         \
  x = rotate(x + m->reg[(0x##n + (s)) % REGISTERS], (0x##n * 3 + (s)) % 63 + 1);          \
  if ((x >> ((s) * 5 % 60)) & 1)                                                          \
    y ^= x * (0x##n | 1);                                                                 \
  else                                                                                    \
    y = rotate(y, (s) + 1) + (uint64_t)(s);

#define OPCODE(n)                                                                      \
  NOINLINE static void opcode_##n(struct machine *m) {                                 \
    uint64_t x = m->reg[0x##n % REGISTERS];                                            \
    uint64_t y = m->reg[(0x##n >> 4) % REGISTERS] ^ 0x##n;                             \
    PART(n, 0) PART(n, 1) PART(n, 2) PART(n, 3) PART(n, 4) PART(n, 5) PART(n, 6)       \
    PART(n, 7) PART(n, 8) PART(n, 9) PART(n, 10) PART(n, 11) PART(n, 12) PART(n, 13)   \
    if ((y & 0x1f) == (0x##n & 0x1f)) y = helpers[0x##n % 32](y);                      \
    m->reg[(0x##n * 5) % REGISTERS] = x ^ y;                                           \
    m->steps++;                                                                        \
  }
STAMP256(OPCODE)

typedef void (*opcode_fn)(struct machine *);
#define OPCODE_ENTRY(n) opcode_##n,
static const opcode_fn opcodes[OPCODES] = {STAMP256(OPCODE_ENTRY)};

// Scripts are made of phrases, as compiled code repeats idioms
NOINLINE static void build(uint64_t *state) {
  uint8_t phrase[16][12];
  for (int p = 0; p < 16; p++) {
    for (int i = 0; i < 12; i++) phrase[p][i] = (uint8_t)(next_random(state) % OPCODES);
  }
  for (int s = 0; s < SCRIPTS; s++) {
    int length = 0;
    while (length + 12 <= SCRIPT_MAX) {
      int p = (int)(next_random(state) % 16);
      for (int i = 0; i < 12; i++) {
        script[s][length++] = (next_random(state) % 32) ? phrase[p][i] : (uint8_t)(next_random(state) % OPCODES);
      }
    }
    script_length[s] = (uint8_t)length;
  }
}

// Interpret one script, with a garbage collection check now and then
NOINLINE static uint64_t interpret(struct machine *m, int s) {
  for (int pc = 0; pc < script_length[s]; pc++) {
    opcodes[script[s][pc]](m);
    if ((m->steps & 63) == 0) m->reg[1] = helpers[(m->steps >> 6) & 31](m->reg[1]);
  }
  return m->reg[0];
}

int main(void) {
  uint64_t state = 0xa0761d6478bd642fULL * (SEED + 1);
  struct machine m;
  uint64_t total = 0;
  int order[SCRIPTS];
  build(&state);
  for (int r = 0; r < REGISTERS; r++) m.reg[r] = next_random(&state);
  m.steps = 0;
  for (int s = 0; s < SCRIPTS; s++) order[s] = (int)(next_random(&state) % SCRIPTS);

  // The same scripts run in the same order, with an event script now and then
  for (int run = 0; run < RUNS; run++) {
    total += interpret(&m, order[run % SCRIPTS]);
    if (next_random(&state) % 6 == 0) total += interpret(&m, (int)(next_random(&state) % SCRIPTS));
  }
  sink = total;
  return 0;
}
