"""Configuration schedules"""

import bisect


class Schedule:
    """Piecewise-constant value over an index (sample or symbol).

    Built from a single value, or from a list of (first_index, value) pairs in any order.
    The value before the first listed index is the one listed first after sorting.
    """

    def __init__(self, source):
        if isinstance(source, Schedule):
            self.starts, self.values = list(source.starts), list(source.values)
            return
        if isinstance(source, list) and source and isinstance(source[0], tuple) and len(source[0]) == 2 \
                and isinstance(source[0][0], int):
            items = sorted(source, key=lambda item: item[0])
            self.starts = [start for start, _ in items]
            self.values = [value for _, value in items]
        else:
            self.starts, self.values = [0], [source]

    def at(self, index):
        position = bisect.bisect_right(self.starts, index) - 1
        return self.values[max(position, 0)]

    def changes(self):
        return list(zip(self.starts, self.values))

    def constant(self):
        return len(self.values) == 1
