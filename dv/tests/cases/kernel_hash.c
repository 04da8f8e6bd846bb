#include "kernel_common.h"

#ifndef INPUT_SIZE
#define INPUT_SIZE 3200
#endif

#define SEED        0x94D049BB133111EBULL
#define VOCABULARY  (INPUT_SIZE / 4)
#define WORD_SIZE   16
#define TABLE_SIZE  2048
#define FNV_OFFSET  0xCBF29CE484222325ULL
#define FNV_PRIME   0x100000001B3ULL

struct entry {
    const char *word;
    uint32_t length;
    uint32_t count;
    uint64_t hash;
};

static char words[VOCABULARY][WORD_SIZE];
static char text[INPUT_SIZE * WORD_SIZE];
static struct entry table[TABLE_SIZE];
static uint32_t used;

static int word_equal(const char *x, const char *y, uint32_t length)
{
    uint32_t i;

    for (i = 0; i < length; i++)
        if (x[i] != y[i])
            return 0;
    return 1;
}

// OPEN ADDRESSING WITH LINEAR PROBING
static struct entry *table_find(const char *word, uint32_t length, uint64_t hash, int insert)
{
    uint32_t slot = (uint32_t)hash & (TABLE_SIZE - 1);

    for (;;) {
        struct entry *entry = &table[slot];

        if (!entry->word) {
            if (!insert)
                return NULL;
            entry->word = word;
            entry->length = length;
            entry->hash = hash;
            used++;
            return entry;
        }
        if (entry->hash == hash && entry->length == length &&
            word_equal(entry->word, word, length))
            return entry;
        slot = (slot + 1) & (TABLE_SIZE - 1);
    }
}

static uint64_t hash_word(const char *word, uint32_t length)
{
    uint64_t hash = FNV_OFFSET;
    uint32_t i;

    for (i = 0; i < length; i++) {
        hash ^= (uint8_t)word[i];
        hash *= FNV_PRIME;
    }
    return hash;
}

// VOCABULARY AND TEXT
static void vocabulary_generate(uint64_t *state)
{
    int w, i;

    for (w = 0; w < VOCABULARY; w++) {
        int length = 2 + random_below(state, 6) + random_below(state, 6);

        for (i = 0; i < length; i++)
            words[w][i] = (char)('a' + random_below(state, 26));
        words[w][length] = 0;
    }
}

// word ranks follow a rough power law, as in natural text
static void text_generate(uint64_t *state)
{
    char *out = text;
    int n;

    for (n = 0; n < INPUT_SIZE; n++) {
        const char *word = words[random_below(state, random_below(state, VOCABULARY) + 1)];

        while (*word)
            *out++ = *word++;
        *out++ = n % 12 == 11 ? '\n' : ' ';
    }
    *out = 0;
}

static uint32_t count_words(void)
{
    const char *p = text;
    uint32_t total = 0;

    while (*p) {
        const char *start = p;
        uint32_t length;

        while (*p != ' ' && *p != '\n')
            p++;
        length = p - start;
        table_find(start, length, hash_word(start, length), 1)->count++;
        total++;
        p++;
    }
    return total;
}

int main(void)
{
    uint64_t state = SEED;
    uint64_t check = 0;
    uint32_t total, found = 0;
    int w;

    vocabulary_generate(&state);
    text_generate(&state);
    total = count_words();

    // LOOKUPS OF EVERY VOCABULARY WORD
    for (w = 0; w < VOCABULARY; w++) {
        uint32_t length = 0;
        struct entry *entry;

        while (words[w][length])
            length++;
        entry = table_find(words[w], length, hash_word(words[w], length), 0);
        if (entry) {
            found += entry->count;
            check = check * 31 + entry->count;
        }
    }

    kernel_result = check + used;
    return !(total == INPUT_SIZE && found >= total && used <= VOCABULARY);
}
