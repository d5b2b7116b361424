/* Bit toggle counter for a VCD stream */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  char *code;
  int width;
  char *value;
  uint32_t *toggles;
  int seen;
} Signal;

typedef struct {
  char *path;
  int msb;
  int lsb;
  int signal;
} Alias;

static Signal *signals;
static int signal_count;
static int signal_capacity;
static Alias *aliases;
static int alias_count;
static int alias_capacity;
static int *table;
static size_t table_size;

static void *grow(void *buffer, int *capacity, size_t item) {
  *capacity = *capacity ? 2 * *capacity : 1024;
  buffer = realloc(buffer, (size_t)*capacity * item);
  if (!buffer) {
    fprintf(stderr, "vcd_toggles: out of memory\n");
    exit(2);
  }
  return buffer;
}

static uint64_t hash(const char *text, size_t length) {
  uint64_t h = 1469598103934665603ull;
  for (size_t i = 0; i < length; i++) h = (h ^ (unsigned char)text[i]) * 1099511628211ull;
  return h;
}

static int lookup(const char *code, size_t length) {
  size_t slot = hash(code, length) & (table_size - 1);
  while (table[slot] >= 0) {
    Signal *s = &signals[table[slot]];
    if (strlen(s->code) == length && memcmp(s->code, code, length) == 0) return table[slot];
    slot = (slot + 1) & (table_size - 1);
  }
  return -1;
}

static void insert(int index) {
  size_t slot = hash(signals[index].code, strlen(signals[index].code)) & (table_size - 1);
  while (table[slot] >= 0) slot = (slot + 1) & (table_size - 1);
  table[slot] = index;
}

/* Size the code table once for the largest design expected, so aliases are found while the
   header is read */
static void make_table(void) {
  table_size = (size_t)1 << 22;
  table = malloc(table_size * sizeof(int));
  if (!table) {
    fprintf(stderr, "vcd_toggles: out of memory\n");
    exit(2);
  }
  memset(table, 0xff, table_size * sizeof(int));
}

/* Record a new value, counting toggles between two known levels while counting is on */
static void change(int index, const char *bits, size_t length, int counting) {
  Signal *s = &signals[index];
  int width = s->width;
  char pad = (length > 0 && (bits[0] == 'x' || bits[0] == 'z')) ? bits[0] : '0';
  for (int i = 0; i < width; i++) {
    int from_end = width - 1 - i;
    char next = from_end < (int)length ? bits[length - 1 - from_end] : pad;
    char last = s->value[i];
    if (counting && s->seen && next != last && (next == '0' || next == '1') && (last == '0' || last == '1'))
      s->toggles[i]++;
    s->value[i] = next;
  }
  s->seen = 1;
}

static char scope[64][512];

int main(int argc, char **argv) {
  if (argc != 4) {
    fprintf(stderr, "usage: vcd_toggles <vcd> <report> <window signal>\n");
    return 2;
  }
  FILE *in = fopen(argv[1], "r");
  if (!in) {
    perror(argv[1]);
    return 2;
  }
  static char buffer[1 << 16];
  setvbuf(in, NULL, _IOFBF, 1 << 22);
  char *line = NULL;
  size_t capacity = 0;
  ssize_t length;
  int depth = 0;
  make_table();

  /* Read the header */
  while ((length = getline(&line, &capacity, in)) > 0) {
    char kind[32], name[512], code[64], type[32], range[64];
    int width;
    if (sscanf(line, " $scope %31s %511s", kind, name) == 2) {
      if (depth < 64) snprintf(scope[depth], sizeof scope[depth], "%s", name);
      depth++;
    } else if (strstr(line, "$upscope")) {
      depth--;
    } else if (sscanf(line, " $var %31s %d %63s %511s %63s", type, &width, code, name, range) >= 4) {
      int index = lookup(code, strlen(code));
      if (index < 0) {
        if (signal_count == signal_capacity) signals = grow(signals, &signal_capacity, sizeof(Signal));
        index = signal_count++;
        signals[index].code = strdup(code);
        signals[index].width = width;
        signals[index].value = malloc((size_t)width + 1);
        memset(signals[index].value, 'x', (size_t)width);
        signals[index].toggles = calloc((size_t)width, sizeof(uint32_t));
        signals[index].seen = 0;
        insert(index);
      }
      int msb = width - 1, lsb = 0;
      if (range[0] == '[' && sscanf(range, "[%d:%d]", &msb, &lsb) != 2) {
        if (sscanf(range, "[%d]", &msb) == 1) lsb = msb;
      }
      buffer[0] = 0;
      for (int d = 0; d < depth && d < 64; d++) {
        strncat(buffer, scope[d], sizeof buffer - strlen(buffer) - 2);
        strcat(buffer, ".");
      }
      strncat(buffer, name, sizeof buffer - strlen(buffer) - 1);
      if (alias_count == alias_capacity) aliases = grow(aliases, &alias_capacity, sizeof(Alias));
      aliases[alias_count++] = (Alias){strdup(buffer), msb, lsb, index};
    } else if (strstr(line, "$enddefinitions")) {
      break;
    }
  }
  /* Find the window signal, which is high while toggles count */
  int window = -1;
  for (int a = 0; a < alias_count; a++)
    if (strcmp(aliases[a].path, argv[3]) == 0) window = aliases[a].signal;
  if (window < 0) {
    fprintf(stderr, "vcd_toggles: no signal %s in the VCD\n", argv[3]);
    return 2;
  }

  /* Count toggles while the window is high, leaving out blocks of initial values */
  int counting = 0;
  int in_block = 0;
  long long first_time = -1, last_time = -1, steps = 0;
  while ((length = getline(&line, &capacity, in)) > 0) {
    while (length > 0 && (line[length - 1] == '\n' || line[length - 1] == '\r')) line[--length] = 0;
    if (length == 0) continue;
    char lead = line[0];
    if (lead == '#') {
      long long now = atoll(line + 1);
      counting = signals[window].value[0] == '1';
      if (counting) {
        if (first_time < 0) first_time = now;
        last_time = now;
        steps++;
      }
    } else if (lead == 'b' || lead == 'B') {
      char *space = strchr(line, ' ');
      if (!space) continue;
      int index = lookup(space + 1, strlen(space + 1));
      if (index >= 0) change(index, line + 1, (size_t)(space - line - 1), counting && !in_block);
    } else if (lead == '0' || lead == '1' || lead == 'x' || lead == 'X' || lead == 'z' || lead == 'Z') {
      int index = lookup(line + 1, (size_t)length - 1);
      char bit = (char)(lead | 0x20);
      if (index >= 0) change(index, &bit, 1, counting && !in_block);
    } else if (lead == '$') {
      if (strncmp(line, "$dumpvars", 9) == 0 || strncmp(line, "$dumpon", 7) == 0 ||
          strncmp(line, "$dumpoff", 8) == 0) {
        in_block = 1;
      } else if (strncmp(line, "$end", 4) == 0) {
        in_block = 0;
      }
    }
  }
  fclose(in);

  /* Write one line per traced name: path, msb, lsb, then nonzero counts by bit index */
  FILE *out = fopen(argv[2], "w");
  if (!out) {
    perror(argv[2]);
    return 2;
  }
  fprintf(out, "# window %lld %lld %lld\n", first_time, last_time, steps);
  for (int a = 0; a < alias_count; a++) {
    Alias *alias = &aliases[a];
    Signal *s = &signals[alias->signal];
    fprintf(out, "%s %d %d", alias->path, alias->msb, alias->lsb);
    for (int i = 0; i < s->width; i++) {
      if (s->toggles[i]) {
        int bit = alias->msb >= alias->lsb ? alias->msb - i : alias->msb + i;
        fprintf(out, " %d:%u", bit, s->toggles[i]);
      }
    }
    fputc('\n', out);
  }
  fclose(out);
  fprintf(stderr, "vcd_toggles: %d signals, %d names, %lld time steps\n", signal_count, alias_count, steps);
  return 0;
}
