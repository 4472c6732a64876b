# ============================================================================
# pattern.py : regular expression parser and Thompson NFA
# ============================================================================

ALL_BYTES = (1 << 256) - 1
REPEAT_MAX = 255
NFA_STATES_MAX = 200000


class PatternError(Exception):
    pass


# ============================================================================
# Byte sets
# ============================================================================
def byte_set(*values):
    mask = 0
    for value in values:
        mask |= 1 << value
    return mask


def byte_range(low, high):
    return ((1 << (high + 1)) - 1) ^ ((1 << low) - 1)


DIGITS = byte_range(0x30, 0x39)
WORD = byte_range(0x30, 0x39) | byte_range(0x41, 0x5A) | byte_range(0x61, 0x7A) | byte_set(0x5F)
SPACE = byte_set(0x20, 0x09, 0x0A, 0x0D, 0x0C, 0x0B)

CLASS_ESCAPES = {
    "d": DIGITS,
    "D": ALL_BYTES ^ DIGITS,
    "w": WORD,
    "W": ALL_BYTES ^ WORD,
    "s": SPACE,
    "S": ALL_BYTES ^ SPACE,
}

CONTROL_ESCAPES = {
    "n": 0x0A,
    "r": 0x0D,
    "t": 0x09,
    "f": 0x0C,
    "v": 0x0B,
    "a": 0x07,
}

HEX_DIGITS = "0123456789abcdefABCDEF"


# ============================================================================
# Parser
# ============================================================================
# Nodes: ("set", mask), ("cat", [nodes]), ("alt", [nodes]),
# ("repeat", node, minimum, maximum or None)
class Parser:
    def __init__(self, text):
        self.text = text
        self.position = 0

    def error(self, message):
        raise PatternError("%s at position %d in %r" % (message, self.position, self.text))

    def peek(self):
        if self.position < len(self.text):
            return self.text[self.position]
        return None

    def take(self):
        character = self.peek()
        if character is None:
            self.error("unexpected end")
        self.position += 1
        return character

    def parse(self):
        anchored = False
        if self.peek() == "^":
            anchored = True
            self.position += 1
        node = self.parse_alternation()
        if self.peek() is not None:
            self.error("unexpected %r" % self.peek())
        return anchored, node

    def parse_alternation(self):
        branches = [self.parse_sequence()]
        while self.peek() == "|":
            self.position += 1
            branches.append(self.parse_sequence())
        if len(branches) == 1:
            return branches[0]
        return ("alt", branches)

    def parse_sequence(self):
        items = []
        while self.peek() is not None and self.peek() not in "|)":
            items.append(self.parse_repeat())
        return ("cat", items)

    def parse_repeat(self):
        start = self.position
        atom = self.parse_atom()
        character = self.peek()
        if character == "*":
            self.position += 1
            node = ("repeat", atom, 0, None)
        elif character == "+":
            self.position += 1
            node = ("repeat", atom, 1, None)
        elif character == "?":
            self.position += 1
            node = ("repeat", atom, 0, 1)
        elif character == "{":
            minimum, maximum = self.parse_bounds()
            node = ("repeat", atom, minimum, maximum)
        else:
            return atom
        if self.peek() is not None and self.peek() in "*+?{":
            self.position = start
            self.error("repeat of a repeat")
        return node

    def parse_number(self):
        digits = ""
        while self.peek() is not None and self.peek().isdigit():
            digits += self.take()
        if not digits:
            return None
        value = int(digits)
        if value > REPEAT_MAX:
            self.error("repeat bound above %d" % REPEAT_MAX)
        return value

    def parse_bounds(self):
        self.take()
        minimum = self.parse_number()
        if minimum is None:
            self.error("repeat without lower bound")
        maximum = minimum
        if self.peek() == ",":
            self.take()
            maximum = self.parse_number()
        if self.take() != "}":
            self.error("malformed repeat")
        if maximum is not None and maximum < minimum:
            self.error("repeat bounds out of order")
        return minimum, maximum

    def parse_atom(self):
        character = self.take()
        if character == "(":
            if self.text.startswith("?:", self.position):
                self.position += 2
            elif self.peek() == "?":
                self.error("unsupported group")
            node = self.parse_alternation()
            if self.peek() != ")":
                self.error("missing )")
            self.position += 1
            return node
        if character == "[":
            return ("set", self.parse_class())
        if character == ".":
            return ("set", ALL_BYTES)
        if character == "\\":
            return ("set", self.parse_escape(False))
        if character in "*+?{":
            self.position -= 1
            self.error("nothing to repeat")
        if character in "^$":
            self.position -= 1
            self.error("anchor not supported here")
        if character == "]" or character == "}":
            self.position -= 1
            self.error("unescaped %r" % character)
        return ("set", byte_set(ord(character)))

    def parse_escape(self, in_class):
        character = self.take()
        if character in CLASS_ESCAPES:
            return CLASS_ESCAPES[character]
        if character in CONTROL_ESCAPES:
            return byte_set(CONTROL_ESCAPES[character])
        if character == "x":
            digits = self.text[self.position:self.position + 2]
            if len(digits) != 2 or any(digit not in HEX_DIGITS for digit in digits):
                self.error("malformed \\x escape")
            self.position += 2
            return byte_set(int(digits, 16))
        if character == "0":
            if self.peek() is not None and self.peek() in "01234567":
                self.error("octal escape not supported")
            return byte_set(0)
        if character.isalnum():
            self.position -= 1
            self.error("unsupported escape \\%s" % character)
        return byte_set(ord(character))

    def parse_class(self):
        negate = False
        if self.peek() == "^":
            negate = True
            self.position += 1
        mask = 0
        first = True
        while True:
            character = self.peek()
            if character is None:
                self.error("missing ]")
            if character == "]" and not first:
                self.position += 1
                break
            first = False
            low_mask, low = self.parse_class_item()
            if self.peek() == "-" and self.text[self.position + 1:self.position + 2] not in ("]", ""):
                self.position += 1
                high_mask, high = self.parse_class_item()
                if low is None or high is None:
                    self.error("class escape in a range")
                if high < low:
                    self.error("range out of order")
                mask |= byte_range(low, high)
            else:
                mask |= low_mask
        if negate:
            mask ^= ALL_BYTES
        if mask == 0:
            self.error("empty class")
        return mask

    def parse_class_item(self):
        character = self.take()
        if character == "\\":
            escape = self.peek()
            mask = self.parse_escape(True)
            if escape in CLASS_ESCAPES:
                return mask, None
            return mask, mask.bit_length() - 1
        if character == "[":
            self.position -= 1
            self.error("nested class not supported")
        return byte_set(ord(character)), ord(character)


def parse(text):
    return Parser(text).parse()


# ============================================================================
# Node properties
# ============================================================================
def sample(node, generator):
    """One byte string that the expression node matches, drawn at random."""
    kind = node[0]
    if kind == "set":
        mask = node[1]
        values = [byte for byte in range(256) if mask >> byte & 1]
        return bytes([generator.choice(values)])
    if kind == "cat":
        return b"".join(sample(item, generator) for item in node[1])
    if kind == "alt":
        return sample(generator.choice(node[1]), generator)
    _, item, minimum, maximum = node
    upper = minimum + 3 if maximum is None else maximum
    return b"".join(sample(item, generator) for _ in range(generator.randint(minimum, upper)))


def nullable(node):
    kind = node[0]
    if kind == "set":
        return False
    if kind == "cat":
        return all(nullable(item) for item in node[1])
    if kind == "alt":
        return any(nullable(item) for item in node[1])
    return node[2] == 0 or nullable(node[1])


# ============================================================================
# Thompson NFA
# ============================================================================
class Nfa:
    def __init__(self):
        self.edges = []
        self.epsilon = []
        self.accept = {}

    def new_state(self):
        if len(self.edges) >= NFA_STATES_MAX:
            raise PatternError("NFA above %d states" % NFA_STATES_MAX)
        self.edges.append([])
        self.epsilon.append([])
        return len(self.edges) - 1

    def build(self, node):
        kind = node[0]
        if kind == "set":
            start = self.new_state()
            end = self.new_state()
            self.edges[start].append((node[1], end))
            return start, end
        if kind == "cat":
            start = self.new_state()
            end = start
            for item in node[1]:
                item_start, item_end = self.build(item)
                self.epsilon[end].append(item_start)
                end = item_end
            return start, end
        if kind == "alt":
            start = self.new_state()
            end = self.new_state()
            for item in node[1]:
                item_start, item_end = self.build(item)
                self.epsilon[start].append(item_start)
                self.epsilon[item_end].append(end)
            return start, end
        _, item, minimum, maximum = node
        start = self.new_state()
        end = start
        for _ in range(minimum):
            item_start, item_end = self.build(item)
            self.epsilon[end].append(item_start)
            end = item_end
        if maximum is None:
            item_start, item_end = self.build(item)
            self.epsilon[end].append(item_start)
            self.epsilon[item_end].append(item_start)
            self.epsilon[item_end].append(end)
            return start, end
        optional_ends = []
        for _ in range(maximum - minimum):
            optional_ends.append(end)
            item_start, item_end = self.build(item)
            self.epsilon[end].append(item_start)
            end = item_end
        for optional_end in optional_ends:
            self.epsilon[optional_end].append(end)
        return start, end

    def add_rule(self, rule_id, node):
        start, end = self.build(node)
        self.accept[end] = rule_id
        return start


def compile_rule(text):
    anchored, node = parse(text)
    if nullable(node):
        raise PatternError("expression matches the empty string: %r" % text)
    return anchored, node
