// Request dispatcher over many handlers

#include "stamp.h"

#ifndef SEED
#define SEED 1
#endif

#define HANDLERS 256
#define SERVICES 64
#define WORKFLOWS 12
#define WORKFLOW_MAX 24
#define REQUESTS 900

struct request {
  uint32_t kind;
  uint32_t length;
  uint64_t key;
  uint64_t body[4];
};

static uint8_t workflow[WORKFLOWS][WORKFLOW_MAX];
static uint8_t workflow_length[WORKFLOWS];
static uint64_t log_total;
volatile uint64_t sink;

// Shared services the handlers call: storage, caches, encoders
#define SERVICE(n)                                                            \
  NOINLINE static uint64_t service_##n(uint64_t key, uint64_t value) {        \
    uint64_t h = key ^ (0x##n##ULL * 0xff51afd7ed558ccdULL);                  \
    for (int i = 0; i < 5; i++) {                                             \
      h = rotate(h + value, (0x##n + i * 5) % 63 + 1) * 0xc4ceb9fe1a85ec53ULL; \
      if (h & (2ULL << (0x##n % 50))) value ^= h; else value += h >> 7;       \
    }                                                                         \
    return h ^ value;                                                         \
  }
STAMP64(SERVICE)

typedef uint64_t (*service_fn)(uint64_t, uint64_t);
#define SERVICE_ENTRY(n) service_##n,
static const service_fn services[SERVICES] = {STAMP64(SERVICE_ENTRY)};

// Parse, check and log are common to every request
NOINLINE static int parse_header(struct request *request, uint64_t word) {
  request->kind = (uint32_t)(word % HANDLERS);
  request->length = (uint32_t)((word >> 8) & 31) + 1;
  request->key = rotate(word, 17) ^ 0x5bd1e995ULL;
  for (int i = 0; i < 4; i++) request->body[i] = rotate(word * (uint64_t)(i + 1), i * 13 + 3);
  return request->length > 30 ? -1 : 0;
}

NOINLINE static void log_request(const struct request *request, uint64_t result) {
  log_total += result ^ request->key;
  if ((log_total & 0xff) == 0) log_total = rotate(log_total, 9);
}

NOINLINE static uint64_t reject(const struct request *request) {
  return request->key * 3 + request->length;
}

// Each handler validates its fields, calls its services and builds a reply
#define FIELD(n, s)                                                             \
  if ((request->body[(s) & 3] >> (0x##n % 40 + (s))) & 1)                       \
    reply = rotate(reply ^ request->body[(s) & 3], (s) * 9 + 5) + (0x##n << (s)); \
  else                                                                          \
    reply = reply * 0x9e3779b97f4a7c15ULL + request->length + (s);

#define HANDLER(n)                                                                     \
  NOINLINE static uint64_t handler_##n(struct request *request) {                      \
    uint64_t reply = request->key + 0x##n;                                             \
    FIELD(n, 0) FIELD(n, 1) FIELD(n, 2) FIELD(n, 3) FIELD(n, 4) FIELD(n, 5)            \
    FIELD(n, 6) FIELD(n, 7) FIELD(n, 8) FIELD(n, 9)                                    \
    reply ^= services[0x##n % SERVICES](request->key, reply);                          \
    FIELD(n, 10) FIELD(n, 11) FIELD(n, 12) FIELD(n, 13) FIELD(n, 14) FIELD(n, 15)      \
    if ((reply & 7) == (0x##n & 7)) reply += services[(0x##n * 7 + 3) % SERVICES](reply, request->key); \
    return reply;                                                                      \
  }
STAMP256(HANDLER)

typedef uint64_t (*handler_fn)(struct request *);
#define HANDLER_ENTRY(n) handler_##n,
static const handler_fn handlers[HANDLERS] = {STAMP256(HANDLER_ENTRY)};

// Clients repeat workflows, each a fixed chain of request kinds
NOINLINE static void build(uint64_t *state) {
  for (int w = 0; w < WORKFLOWS; w++) {
    workflow_length[w] = (uint8_t)(8 + next_random(state) % (WORKFLOW_MAX - 8));
    for (int i = 0; i < workflow_length[w]; i++) workflow[w][i] = (uint8_t)(next_random(state) % HANDLERS);
  }
}

NOINLINE static uint64_t dispatch(uint64_t word) {
  struct request request;
  uint64_t result;
  if (parse_header(&request, word) != 0) return reject(&request);
  result = handlers[request.kind](&request);
  log_request(&request, result);
  return result;
}

int main(void) {
  uint64_t state = 0xd1b54a32d192ed03ULL * (SEED + 1);
  uint64_t total = 0;
  int request = 0;
  build(&state);

  // Popular workflows come back often, and single stray requests come between them
  while (request < REQUESTS) {
    int w = (int)(next_random(&state) % 16);
    w = w < WORKFLOWS ? w % (WORKFLOWS / 2 + (w & 1) * (WORKFLOWS / 2)) : (int)(next_random(&state) % 3);
    for (int i = 0; i < workflow_length[w]; i++, request++) {
      uint64_t word = ((next_random(&state) & ~0xffULL) & ~(0x1fULL << 8)) | workflow[w][i];
      total += dispatch(word);
    }
    if (next_random(&state) % 4 == 0) total += dispatch(next_random(&state));
  }
  sink = total + log_total;
  return 0;
}
