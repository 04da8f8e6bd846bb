#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 640
#endif

#define SEED       0x5DEECE66DULL
#define KEY_RANGE  INPUT_SIZE
#define POOL_SIZE  KEY_RANGE
#define OPERATIONS (2 * INPUT_SIZE)

struct node {
    struct node *next;
    uint32_t key;
    uint32_t hits;
    uint64_t value;
};

static struct node pool[POOL_SIZE];
static struct node *free_list;
static struct node *head;

static struct node *node_alloc(void)
{
    struct node *node = free_list;

    free_list = node->next;
    return node;
}

static void node_free(struct node *node)
{
    node->next = free_list;
    free_list = node;
}

// SORTED LIST OPERATIONS
static struct node *list_find(uint32_t key)
{
    struct node *node = head;

    while (node && node->key < key)
        node = node->next;
    return node && node->key == key ? node : NULL;
}

static int list_insert(uint32_t key, uint64_t value)
{
    struct node **link = &head;
    struct node *node;

    while (*link && (*link)->key < key)
        link = &(*link)->next;
    if (*link && (*link)->key == key)
        return 0;

    node = node_alloc();
    node->key = key;
    node->hits = 0;
    node->value = value;
    node->next = *link;
    *link = node;
    return 1;
}

static int list_delete(uint32_t key)
{
    struct node **link = &head;
    struct node *node;

    while (*link && (*link)->key < key)
        link = &(*link)->next;
    node = *link;
    if (!node || node->key != key)
        return 0;

    *link = node->next;
    node_free(node);
    return 1;
}

static int list_check(int expected)
{
    struct node *node;
    int count = 0;

    for (node = head; node; node = node->next) {
        if (node->next && node->next->key <= node->key)
            return 0;
        count++;
    }
    return count == expected;
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t sum = 0;
    int length = 0;
    int i;

    for (i = 0; i < POOL_SIZE; i++)
        node_free(&pool[i]);

    // HALF-FULL START
    for (i = 0; i < KEY_RANGE / 2; i++)
        length += list_insert(random_below(&state, KEY_RANGE), i);

    // MIXED LOOKUPS AND UPDATES
    for (i = 0; i < OPERATIONS; i++) {
        uint32_t choice = random_below(&state, 100);
        uint32_t key = random_below(&state, KEY_RANGE);
        struct node *node;

        if (choice < 60) {
            node = list_find(key);
            if (node) {
                node->hits++;
                node->value += i;
                sum += node->value;
            }
        } else if (choice < 80) {
            length += list_insert(key, i);
        } else {
            length -= list_delete(key);
        }
    }

    kernel_result = sum + length;
    return !list_check(length);
}
