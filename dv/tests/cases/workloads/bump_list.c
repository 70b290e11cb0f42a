/* Session list from a bump allocator */

#include <stddef.h>
#include <stdint.h>

#define SESSIONS 320
#define PASSES 40
#define BUFFER_BYTES 40
#define ARENA_BYTES (SESSIONS * 64)

enum { CLOSED, OPEN, DRAINING };

struct session {
  struct session *next;
  int32_t id;
  int16_t state;
  int16_t retries;
};

static uint8_t arena[ARENA_BYTES] __attribute__((aligned(16)));
static size_t arena_used;

/* Hand out memory in order, the way a bump allocator does */
static void *bump_alloc(size_t bytes) {
  void *block = &arena[arena_used];
  arena_used += (bytes + 7) & ~(size_t)7;
  return block;
}

/* Open each session with its receive buffer behind it, so the list steps by one fixed amount */
static struct session *open_sessions(uint32_t seed) {
  struct session *head = 0;
  struct session *tail = 0;
  uint32_t state = seed;
  for (int32_t i = 0; i < SESSIONS; i++) {
    struct session *item = bump_alloc(sizeof(struct session));
    bump_alloc(BUFFER_BYTES);
    state = state * 1664525u + 1013904223u;
    item->next = 0;
    item->id = 1000 + i;
    item->state = (state >> 28) < 11 ? OPEN : (state >> 28) < 14 ? DRAINING : CLOSED;
    item->retries = (int16_t)((state >> 20) & 7);
    if (tail)
      tail->next = item;
    else
      head = item;
    tail = item;
  }
  return head;
}

/* Sum the retries of the open sessions and count the draining ones */
static int64_t __attribute__((noipa)) scan(const struct session *head) {
  int64_t retries = 0;
  int64_t draining = 0;

  /* Keep the sums free of an if-else, which makes GCC copy the next-pointer load into both arms */
  for (const struct session *item = head; item; item = item->next) {
    retries += item->state == OPEN ? item->retries : 0;
    draining += item->state == DRAINING;
  }
  return retries * 1024 + draining;
}

int main(void) {
  const struct session *head = open_sessions(4177u);
  int64_t first = scan(head);

  /* Scan the same list again, as a periodic sweep over live sessions would */
  int64_t total = 0;
  for (int pass = 0; pass < PASSES; pass++) {
    int64_t sum = scan(head);
    if (sum != first) return 1;
    total += sum;
  }
  return total == first * PASSES && first > 0 ? 0 : 2;
}
