LISTED = 40


class Rules:
    def __init__(self, waiver_path):
        self.passed = 0
        self.failed = 0
        self.judged = set()
        self.waivers = {}
        self.bad_waivers = []
        with open(waiver_path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                words = line.split(None, 2)
                # a reason is a sentence, not a word
                if len(words) < 3 or len(words[2].split()) < 4:
                    self.bad_waivers.append("%s:%d: waiver without a reason" % (waiver_path, number))
                    continue
                self.waivers[(words[0], words[1])] = [words[2], False]

    def result(self, rule, problems, label="FAIL"):
        if problems:
            print("%s %s  %d violations" % (label, rule, len(problems)))
            for problem in problems[:LISTED]:
                print("  " + problem)
            if len(problems) > LISTED:
                print("  and %d more" % (len(problems) - LISTED))
            self.failed += 1
        else:
            print("PASS %s" % rule)
            self.passed += 1

    # A check that could not run is an ERROR, which the known-issues list
    # never turns into an expected failure.
    def broken(self, rule, reason):
        self.judged.add(rule)
        self.result(rule, ["check could not run: " + reason], label="ERROR")

    def judge(self, rule, problems, objects):
        self.judged.add(rule)
        kept = []
        for problem, name in zip(problems, objects):
            waiver = self.waivers.get((rule, name))
            if waiver:
                waiver[1] = True
                print("waived %s %s: %s" % (rule, name, waiver[0]))
            else:
                kept.append(problem)
        self.result(rule, kept)

    def finish(self, name):
        stale = ["%s %s" % key for key, (_, used) in self.waivers.items()
                 if key[0] in self.judged and not used]
        self.result(name, self.bad_waivers + ["unused waiver: " + item for item in stale])
        print("%d passed, %d failed" % (self.passed, self.failed))
        return 0 if self.failed == 0 else 1
