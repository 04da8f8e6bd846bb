#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 2000
#endif

#define SEED      0xC2B2AE3D27D4EB4FULL
#define KEY_RANGE (1u << 20)
#define QUERIES   (INPUT_SIZE / 2)

struct tree {
    struct tree *left;
    struct tree *right;
    uint32_t key;
    uint32_t weight;
};

static struct tree pool[INPUT_SIZE];
static int pool_used;

// RECURSIVE OPERATIONS
static struct tree *tree_insert(struct tree *node, uint32_t key, uint32_t weight)
{
    if (!node) {
        node = &pool[pool_used++];
        node->left = node->right = NULL;
        node->key = key;
        node->weight = weight;
        return node;
    }
    if (key < node->key)
        node->left = tree_insert(node->left, key, weight);
    else if (key > node->key)
        node->right = tree_insert(node->right, key, weight);
    else
        node->weight += weight;
    return node;
}

static const struct tree *tree_find(const struct tree *node, uint32_t key)
{
    if (!node || node->key == key)
        return node;
    return tree_find(key < node->key ? node->left : node->right, key);
}

static int tree_height(const struct tree *node)
{
    int left, right;

    if (!node)
        return 0;
    left = tree_height(node->left);
    right = tree_height(node->right);
    return 1 + (left > right ? left : right);
}

static uint32_t tree_size(const struct tree *node)
{
    return node ? 1 + tree_size(node->left) + tree_size(node->right) : 0;
}

static uint64_t range_weight(const struct tree *node, uint32_t low, uint32_t high)
{
    uint64_t sum = 0;

    if (!node)
        return 0;
    if (low < node->key)
        sum += range_weight(node->left, low, high);
    if (node->key >= low && node->key <= high)
        sum += node->weight;
    if (high > node->key)
        sum += range_weight(node->right, low, high);
    return sum;
}

static int in_order(const struct tree *node, uint32_t *last, int *first)
{
    if (!node)
        return 1;
    if (!in_order(node->left, last, first))
        return 0;
    if (!*first && node->key <= *last)
        return 0;
    *first = 0;
    *last = node->key;
    return in_order(node->right, last, first);
}

static void tree_mirror(struct tree *node)
{
    struct tree *t;

    if (!node)
        return;
    tree_mirror(node->left);
    tree_mirror(node->right);
    t = node->left;
    node->left = node->right;
    node->right = t;
}

int main(void)
{
    uint64_t state = SEED;
    struct tree *root = NULL;
    uint64_t check = 0;
    uint32_t last = 0;
    int first = 1;
    int i;

    // BUILD FROM RANDOM KEYS
    for (i = 0; i < INPUT_SIZE; i++)
        root = tree_insert(root, random_below(&state, KEY_RANGE), 1 + random_below(&state, 100));

    // WALKS
    check = tree_height(root);
    check = check * 31 + tree_size(root);
    for (i = 0; i < QUERIES; i++) {
        uint32_t key = random_below(&state, KEY_RANGE);
        const struct tree *node = tree_find(root, key);

        if (node)
            check += node->weight;
        if (i % 32 == 0) {
            uint32_t low = random_below(&state, KEY_RANGE);

            check = check * 31 + range_weight(root, low, low + KEY_RANGE / 16);
        }
    }
    if (!in_order(root, &last, &first))
        return 1;

    tree_mirror(root);
    check = check * 31 + tree_height(root);
    tree_mirror(root);

    kernel_result = check;
    return tree_size(root) != (uint32_t)pool_used;
}
