/* Linked list walks */

#include <stddef.h>
#include <stdint.h>

#include "grt_cases.h"

#define COUNT 400

/* Walk hashes forward and backward, from grt_expected.py */
#define EXPECTED_FORWARD 0x7127b5b8834346c8ULL
#define EXPECTED_BACKWARD 0x57f42ee1d3ead7b8ULL

struct node {
  struct node *next;
  uint64_t value;
};

static struct node pool[COUNT];
static uint16_t order[COUNT];

static uint64_t walk(const struct node *node, int *count, uint64_t *sum)
{
  uint64_t hash = 0;
  *count = 0;
  *sum = 0;
  for (; node != NULL; node = node->next) {
    hash = hash * 31 + node->value;
    *sum += node->value;
    (*count)++;
  }
  return hash;
}

static struct node *reverse(struct node *node)
{
  struct node *previous = NULL;
  while (node != NULL) {
    struct node *next = node->next;
    node->next = previous;
    previous = node;
    node = next;
  }
  return previous;
}

/* Unlink every node whose value is a multiple of three */
static struct node *remove_thirds(struct node *head)
{
  struct node **link = &head;
  while (*link != NULL) {
    if ((*link)->value % 3 == 0)
      *link = (*link)->next;
    else
      link = &(*link)->next;
  }
  return head;
}

int main(void)
{
  uint64_t state = 0xda3e39cb94b95bdbULL;

  /* Shuffle the node order */
  for (int index = 0; index < COUNT; index++)
    order[index] = (uint16_t)index;
  for (int index = COUNT - 1; index > 0; index--) {
    int other = (int)(grt_random(&state) % (uint64_t)(index + 1));
    uint16_t value = order[index];
    order[index] = order[other];
    order[other] = value;
  }

  /* Link the nodes in shuffled order, each holding its pool index */
  for (int index = 0; index < COUNT; index++) {
    struct node *node = &pool[order[index]];
    node->value = order[index];
    node->next = index + 1 < COUNT ? &pool[order[index + 1]] : NULL;
  }
  struct node *head = &pool[order[0]];

  int count;
  uint64_t sum;
  if (walk(head, &count, &sum) != EXPECTED_FORWARD || count != COUNT || sum != COUNT * (COUNT - 1) / 2)
    return 1;

  head = reverse(head);
  if (walk(head, &count, &sum) != EXPECTED_BACKWARD || count != COUNT)
    return 2;

  head = remove_thirds(head);
  if (walk(head, &count, &sum) == 0 || count != COUNT - (COUNT + 2) / 3)
    return 3;
  if (sum != COUNT * (COUNT - 1) / 2 - 3 * ((COUNT - 1) / 3) * ((COUNT - 1) / 3 + 1) / 2)
    return 4;
  return 0;
}
