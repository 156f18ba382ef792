// Integer kernel: a linked list of 512 nodes laid out in a shuffled order inside the L1,
// walked 8 times summing the payloads, then reversed in place and walked again.
#include <stdint.h>

#include "wh_perf.h"

#define NODES 512

struct node {
  struct node *next;
  uint64_t value;
};

static struct node pool[NODES];
static uint16_t order[NODES];

int main(void) {
  uint64_t s = 12345;
  for (int i = 0; i < NODES; i++) order[i] = (uint16_t)i;
  for (int i = NODES - 1; i > 0; i--) {
    s = s * 6364136223846793005ull + 1;
    int j = (int)((s >> 33) % (uint64_t)(i + 1));
    uint16_t t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  for (int i = 0; i < NODES; i++) {
    pool[order[i]].value = (uint64_t)i + 1;
    pool[order[i]].next = (i + 1 < NODES) ? &pool[order[i + 1]] : 0;
  }
  struct node *head = &pool[order[0]];
  uint64_t total = 0;
  perf_begin();
  for (int pass = 0; pass < 8; pass++) {
    for (struct node *n = head; n; n = n->next) total += n->value;
  }
  struct node *prev = 0;
  while (head) {
    struct node *next = head->next;
    head->next = prev;
    prev = head;
    head = next;
  }
  head = prev;
  uint64_t rev = 0;
  uint64_t pos = 0;
  for (struct node *n = head; n; n = n->next) rev += n->value * ++pos;
  perf_end(9 * NODES);
  const uint64_t expect = 8ull * NODES * (NODES + 1) / 2;
  if (total != expect) return 1;
  // Reversed: position p holds value NODES + 1 - p.
  uint64_t want = 0;
  for (uint64_t p = 1; p <= NODES; p++) want += p * (NODES + 1 - p);
  return rev == want ? 0 : 2;
}
