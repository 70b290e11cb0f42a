/* Linked-list pointer chase */

#include <stdint.h>

#define NODES 512
#define PASSES 40

struct node {
  struct node *next;
  int64_t value;
  int32_t weight;
};

static struct node pool[NODES];
static uint32_t order[NODES];

static uint32_t next_random(uint32_t *state) {
  *state = *state * 1664525u + 1013904223u;
  return *state >> 8;
}

/* Link the nodes in a shuffled order so the addresses do not stride */
static struct node *build_list(uint32_t seed) {
  uint32_t state = seed;
  for (uint32_t i = 0; i < NODES; i++) order[i] = i;
  for (uint32_t i = NODES - 1; i > 0; i--) {
    uint32_t j = next_random(&state) % (i + 1);
    uint32_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (uint32_t i = 0; i < NODES; i++) {
    struct node *item = &pool[order[i]];
    item->next = (i + 1 < NODES) ? &pool[order[i + 1]] : 0;
    item->value = (int64_t)order[i] * 977 - 40000;
    item->weight = (int32_t)(i & 7);
  }
  return &pool[order[0]];
}

static int64_t __attribute__((noipa)) walk(const struct node *head) {
  int64_t sum = 0;
  for (const struct node *item = head; item; item = item->next) {
    if (item->weight > 3)
      sum += item->value;
    else
      sum -= item->weight;
  }
  return sum;
}

int main(void) {
  const struct node *head = build_list(12345u);
  int64_t first = walk(head);
  int64_t total = 0;

  /* Walk the same list again so its loads repeat */
  for (int pass = 0; pass < PASSES; pass++) {
    int64_t sum = walk(head);
    if (sum != first) return 1;
    total += sum;
  }
  return total == first * PASSES ? 0 : 2;
}
