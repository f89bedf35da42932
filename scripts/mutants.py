#!/usr/bin/env python3
import argparse
import csv
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

UNITS = ('fe', 'acq', 'sfd', 'sts_feed', 'sts_corr', 'seg_comb', 'fp', 'csr')
UNIT_TESTS = {'acq': 'test-unit-acq', 'sts_corr': 'test-unit-sts_corr', 'fp': 'test-unit-fp'}
COLUMNS = ('id', 'unit', 'file', 'line', 'class', 'operator', 'old', 'new', 'test', 'seed', 'proof', 'waiver')
OPERATORS = ('invert', 'swap', 'constant', 'stuck', 'select', 'operator', 'reset')
MAX_WAIVERS = 2
KILL_EVIDENCE = re.compile(r'^(mismatch|watchdog)\b|assertion failed', re.M | re.I)
PASSING = ('killed',)
EXCUSED = ('waived', 'equivalent')

# tokens

TOKEN = re.compile(r"""
    (?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01]\b|\d[\d_]*)
  | (?P<id>\$?[A-Za-z_][\w$]*(?:::[A-Za-z_][\w$]*)*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<->|->|\+:|-:|\+\+|--|[-+*/&|^]=|\*\*|&&|\|\||<=|>=|==|!=|<<|>>
        |~&|~\||~\^|\^~|[-+*/%&|^~!<>=?:])
  | (?P<punct>[()\[\]{},;.#@'])
  | (?P<space>\s+)
  | (?P<other>.)
""", re.X)

KEYWORDS = {
    'if', 'else', 'begin', 'end', 'case', 'casez', 'casex', 'endcase', 'unique', 'unique0', 'priority',
    'default', 'assign', 'return', 'always', 'always_ff', 'always_comb', 'always_latch', 'for', 'inside',
}
DECLARATIONS = {
    'import', 'export', 'typedef', 'localparam', 'parameter', 'input', 'output', 'inout', 'logic', 'wire',
    'reg', 'bit', 'byte', 'int', 'integer', 'shortint', 'longint', 'genvar', 'var', 'enum', 'struct', 'union',
    'package', 'endpackage', 'module', 'endmodule', 'interface', 'endinterface', 'function', 'endfunction',
    'task', 'endtask', 'generate', 'endgenerate', 'initial', 'final', 'for', 'foreach', 'while', 'repeat',
    'forever', 'always', 'always_ff', 'always_comb', 'always_latch', 'assert', 'assume', 'cover',
    'property', 'endproperty', 'sequence', 'endsequence', 'default', 'endcase',
}
BINARY = {'+', '-', '*', '/', '%', '&', '|', '^', '&&', '||', '<', '<=', '>', '>=', '==', '!=', '<<', '>>',
          '>>>', '<<<', '===', '!=='}
CHANGED = {'+': '-', '-': '+', '&': '|', '|': '&', '^': '|', '&&': '||', '||': '&&', '<': '<=', '<=': '<',
           '>': '>=', '>=': '>', '==': '!=', '!=': '==', '<<': '>>', '>>': '<<', '>>>': '>>'}
ORDERED = {'-', '<', '<=', '>', '>=', '<<', '>>', '>>>'}
PRECEDENCE = {'**': 10, '*': 9, '/': 9, '%': 9, '+': 8, '-': 8, '<<': 7, '>>': 7, '>>>': 7, '<<<': 7, '<': 6,
              '<=': 6, '>': 6, '>=': 6, '==': 5, '!=': 5, '===': 5, '!==': 5, '&': 4, '^': 3, '|': 2,
              '&&': 1, '||': 0}
UNARY = {'!', '~', '-', '+', '&', '|', '^', '~&', '~|', '~^', '^~'}
OPENING = {'(': ')', '[': ']', '{': '}'}
CONTROL_NAME = re.compile(
    r'(^|_)(v|vld|state|step|cnt|count|counter|ptr|idx|index|phase|mode|sel|busy|done|valid|ready|en|ena|enable'
    r'|req|ack|start|stop|first|last|pending|flag|fin|kill|arm|abort|pop|push|full|empty|idle|active|open'
    r'|drain|draining|err|error|timeout|hold|match|det|we|wr|rd|go|fire|wait|left|words|consume|deliver'
    r'|reach|late|over|underrun|irq|replay|fill|used|clear|flush|run|tick|wrap|timer|confirm|commit)($|_)')
ONE_BIT = re.compile(
    r'^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(?:logic|wire|reg|bit)\s+(?:signed\s+|unsigned\s+)?'
    r'([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*[,;)]')


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)

    def __repr__(self):
        return self.text


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind != 'space':
            tokens.append(Token(kind, match.group(), match.start()))
    return tokens


def partners(tokens):
    pairs = {}
    stack = []
    for index, token in enumerate(tokens):
        if token.text in OPENING:
            stack.append(index)
        elif token.text in (')', ']', '}'):
            if stack and OPENING[tokens[stack[-1]].text] == token.text:
                opener = stack.pop()
                pairs[opener] = index
                pairs[index] = opener
            else:
                stack = []
    return pairs


def depth_change(tokens):
    return sum(1 if t.text in OPENING else -1 if t.text in (')', ']', '}') else 0 for t in tokens)


def operand_end(token):
    if token.kind == 'num':
        return True
    if token.kind == 'id':
        return token.text not in KEYWORDS
    return token.text in (')', ']', '}')


# line scanner

class Line:
    def __init__(self, number, raw, code, tokens):
        self.number = number
        self.raw = raw
        self.code = code
        self.tokens = tokens
        self.kind = None
        self.assign = None
        self.lvalue = None
        self.lhs = None
        self.condition = None
        self.label = None
        self.reset = False
        self.whole = False


def strip_comment(raw, in_block):
    code = ''
    index = 0
    while index < len(raw):
        if in_block:
            close = raw.find('*/', index)
            if close < 0:
                return code, True, True
            index = close + 2
            in_block = False
            continue
        match = re.compile(r'//|/\*|"').search(raw, index)
        if not match:
            code += raw[index:]
            break
        code += raw[index:match.start()]
        if match.group() == '//':
            break
        if match.group() == '"':
            close = raw.find('"', match.end())
            close = len(raw) if close < 0 else close + 1
            code += raw[match.start():close]
            index = close
            continue
        in_block = True
        index = match.end()
        return code, in_block, True
    return code, in_block, False


def lvalue_end(tokens, pairs, start):
    index = start
    if index < len(tokens) and tokens[index].text == '{':
        return pairs.get(index, -1) + 1
    if index >= len(tokens) or tokens[index].kind != 'id' or tokens[index].text in KEYWORDS:
        return -1
    index += 1
    while index < len(tokens):
        if tokens[index].text == '[' and index in pairs:
            index = pairs[index] + 1
        elif tokens[index].text == '.' and index + 1 < len(tokens) and tokens[index + 1].kind == 'id':
            index += 2
        else:
            break
    return index


def lvalue_name(tokens, start, end):
    names = [t.text for t in tokens[start:end] if t.kind == 'id']
    return names[-1] if names else None


def is_declaration(tokens):
    if not tokens or tokens[0].kind != 'id':
        return False
    if tokens[0].text in DECLARATIONS:
        return True
    text = ' '.join(t.text for t in tokens)
    text = re.sub(r'\[[^\[\]]*\]', ' ', re.sub(r'\[[^\[\]]*\]', ' ', text))
    return bool(re.fullmatch(r'[\w:]+\s+(signed\s+|unsigned\s+)?\w+(\s*,\s*\w+)*\s*;?', text.strip()))


def is_instance(tokens):
    if len(tokens) < 2 or tokens[0].kind != 'id' or tokens[0].text in KEYWORDS:
        return False
    if tokens[1].text == '#':
        return True
    return len(tokens) > 2 and tokens[1].kind == 'id' and tokens[2].text == '('


def scan(path):
    text = Path(path).read_text().splitlines()
    head = '\n'.join(text[:3]).lower()
    if 'generated by' in head or 'do not edit' in head:
        return [], set(), set()
    one_bit = set()
    loops = set(re.findall(r'\bfor\s*\(\s*(?:genvar|int|integer)?\s*(?:unsigned\s+)?(\w+)\s*=', '\n'.join(text)))
    for raw in text:
        match = ONE_BIT.match(raw)
        if match and '[' not in raw.split('//')[0]:
            one_bit.update(name.strip() for name in match.group(1).split(','))

    lines = []
    in_block = False
    skips = []
    statement = None
    depth = 0
    blocks = 0
    reset_level = None
    reset_next = False
    for number, raw in enumerate(text, 1):
        code, in_block, broken = strip_comment(raw, in_block)
        stripped = code.strip()
        if broken:
            statement = None
            continue
        if stripped.startswith('`'):
            word = stripped.split()[0]
            name = stripped.split()[1] if len(stripped.split()) > 1 else ''
            if word in ('`ifdef', '`ifndef'):
                skips.append([word == '`ifndef' and name == 'SYNTHESIS', name == 'SYNTHESIS'])
            elif word in ('`else', '`elsif') and skips and skips[-1][1]:
                skips[-1][0] = not skips[-1][0]
            elif word == '`endif' and skips:
                skips.pop()
            continue
        if any(skip for skip, _ in skips) or not stripped:
            continue
        tokens = tokenize(code)
        line = Line(number, raw, code, tokens)
        words = [t.text for t in tokens]
        pairs = partners(tokens)

        # statement kind, continued or new
        continued = statement is not None
        if continued:
            line.kind = statement['kind']
            line.lhs = statement['lhs']
            line.reset = statement['reset']
        else:
            first = 0
            while first < len(tokens) and tokens[first].text in ('end', 'else', 'begin'):
                first += 1
            rest = tokens[first:]
            head_word = rest[0].text if rest else ''
            if not rest:
                line.kind = 'structure'
            elif head_word in ('unique', 'unique0', 'priority') and len(rest) > 1:
                head_word = rest[1].text
            if not rest:
                pass
            elif head_word == 'if':
                line.kind = 'if'
                opener = next((i for i in range(first, len(tokens)) if tokens[i].text == '('), None)
                if opener is not None and opener in pairs:
                    line.condition = (opener, pairs[opener])
                    after = pairs[opener] + 1
                    tail = [t.text for t in tokens[after:]]
                    if tail and tail != ['begin'] and tail[-1] == ';':
                        end = lvalue_end(tokens, pairs, after)
                        if 0 < end < len(tokens) and tokens[end].text in ('<=', '='):
                            line.assign = end
                            line.lvalue = after
                            line.lhs = lvalue_name(tokens, after, end)
            elif head_word in ('case', 'casez', 'casex'):
                line.kind = 'case'
            elif head_word == 'assign':
                line.kind = 'assign'
                end = lvalue_end(tokens, pairs, first + 1)
                if 0 < end < len(tokens) and tokens[end].text == '=':
                    line.assign = end
                    line.lvalue = first + 1
                    line.lhs = lvalue_name(tokens, first + 1, end)
            elif head_word == 'return':
                line.kind = 'assign'
            elif head_word.startswith('$') or head_word in DECLARATIONS or rest[0].text == '.' \
                    or is_declaration(rest) or is_instance(rest):
                line.kind = 'skip'
            else:
                end = lvalue_end(tokens, pairs, first)
                if 0 < end < len(tokens) and tokens[end].text in ('<=', '='):
                    line.kind = 'assign'
                    line.assign = end
                    line.lvalue = first
                    line.lhs = lvalue_name(tokens, first, end)
                else:
                    colon = next((i for i, t in enumerate(tokens) if t.text == ':' and not any(
                        o < i < pairs.get(o, -1) for o in pairs if tokens[o].text in OPENING)), None)
                    if colon is not None and '?' not in words[:colon]:
                        line.kind = 'label'
                        line.label = (first, colon)
                        after = colon + 1
                        end = lvalue_end(tokens, pairs, after)
                        if 0 < end < len(tokens) and tokens[end].text in ('<=', '='):
                            line.assign = end
                            line.lvalue = after
                            line.lhs = lvalue_name(tokens, after, end)
                    else:
                        line.kind = 'skip'
            if reset_next and line.kind == 'assign':
                line.reset = True
                reset_next = False
            elif reset_level is not None and blocks > reset_level:
                line.reset = line.kind == 'assign'

        # statement end and block nesting
        depth = max(0, depth + depth_change(tokens))
        ends = depth == 0 and words and (words[-1] in (';', 'begin', 'end', 'endcase', 'else', ')')
                                         or words[-1].startswith('end') or line.kind in ('if', 'label'))
        if line.kind in ('skip', 'assign') and not ends:
            statement = {'kind': line.kind, 'lhs': line.lhs, 'reset': line.reset}
        elif ends:
            statement = None
        line.whole = not continued and statement is None and words[-1:] == [';'] and depth == 0
        for word in words:
            if word == 'begin':
                blocks += 1
            elif word == 'end':
                blocks -= 1
                if reset_level is not None and blocks <= reset_level:
                    reset_level = None
        if line.kind == 'if' and line.condition and 'i_rst_n' in words[line.condition[0]:line.condition[1]]:
            if words[-1] == 'begin':
                reset_level = blocks - 1
            elif line.assign is None:
                reset_next = True
        elif line.kind == 'if' and reset_level is not None and words[0] == 'end' and 'else' in words:
            reset_level = None
        lines.append(line)
    return lines, one_bit, loops


# mutation sites

def left_primary(tokens, pairs, end):
    index = end
    while True:
        token = tokens[index]
        if token.text in (')', ']', '}') and index in pairs:
            index = pairs[index]
            if token.text == ')' and index > 0 and tokens[index - 1].text == "'":
                index -= 2
                if index >= 0 and tokens[index].text == ')' and index in pairs:
                    index = pairs[index]
                if index < 0:
                    return None
                break
            if token.text == ')' and index > 0 and tokens[index - 1].kind == 'id' \
                    and tokens[index - 1].text not in KEYWORDS:
                index -= 1
                continue
            if token.text == ']' and index > 0 and operand_end(tokens[index - 1]):
                index -= 1
                continue
            break
        if token.kind in ('id', 'num') and token.text not in KEYWORDS:
            if index >= 2 and tokens[index - 1].text == '.' and operand_end(tokens[index - 2]):
                index -= 2
                continue
            break
        return None
    if index > 0 and tokens[index - 1].text in UNARY and (index < 2 or not operand_end(tokens[index - 2])):
        index -= 1
    return index


def right_primary(tokens, pairs, start):
    index = start
    while index < len(tokens) and tokens[index].text in UNARY:
        index += 1
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text in ('(', '{'):
        if index not in pairs:
            return None
        index = pairs[index]
    elif token.kind in ('id', 'num') and token.text not in KEYWORDS:
        pass
    else:
        return None
    while index + 1 < len(tokens):
        following = tokens[index + 1].text
        if following == "'" and index + 2 < len(tokens) and tokens[index + 2].text == '(' \
                and index + 2 in pairs:
            index = pairs[index + 2]
        elif following in ('[', '(') and index + 1 in pairs and tokens[index].text not in ('}',):
            index = pairs[index + 1]
        elif following == '.' and index + 2 < len(tokens) and tokens[index + 2].kind == 'id':
            index += 2
        else:
            break
    return index


def masked(tokens, pairs):
    mask = [False] * len(tokens)
    for index, token in enumerate(tokens):
        if token.text == '[' and index in pairs:
            for inner in range(index, pairs[index] + 1):
                mask[inner] = True
        if token.text == "'" and index > 0:
            before = index - 1
            if tokens[before].text == ')' and before in pairs:
                for inner in range(pairs[before], index + 1):
                    mask[inner] = True
            elif tokens[before].kind in ('id', 'num'):
                mask[before] = mask[index] = True
        if token.kind == 'num' and index + 1 < len(tokens) and tokens[index + 1].text == '{':
            mask[index] = True
        if token.text == '(' and index in pairs and pairs[index] + 1 < len(tokens) \
                and tokens[pairs[index] + 1].text == '{':
            for inner in range(index, pairs[index] + 1):
                mask[inner] = True
    return mask


def selects(tokens, pairs):
    found = []
    for index, token in enumerate(tokens):
        if token.text == '[' and index in pairs and index > 0 and operand_end(tokens[index - 1]):
            found.append((index, pairs[index]))
    return found


def has_signal(tokens, loops):
    return any(t.kind == 'id' and not t.text.startswith('$') and t.text not in KEYWORDS and not t.text.isupper()
               and t.text not in loops for t in tokens)


def low_precedence(expr):
    flat = expr
    while re.search(r'\[[^\[\]]*\]', flat):
        flat = re.sub(r'\[[^\[\]]*\]', '', flat)
    return bool(re.search(r'[?:<>=&|^!~]', flat))


def offset(expr, delta):
    text = expr.strip()
    if re.fullmatch(r'\d+', text):
        value = int(text) + delta
        return str(value) if value >= 0 else None
    match = re.fullmatch(r'(.*?)(\s*)([+-])(\s*)(\d+)', text)
    if match and match.group(1) and not low_precedence(match.group(1)):
        base, space, sign = match.group(1), match.group(2), match.group(3)
        value = (int(match.group(5)) if sign == '+' else -int(match.group(5))) + delta
        if value == 0:
            return base
        return f'{base}{space}{"+" if value > 0 else "-"}{space}{abs(value)}'
    space = ' ' if ' ' in text or len(text) > 1 and not re.search(r'[-+*]', text) and ' ' in expr else ''
    if low_precedence(text):
        text = f'({text})'
    return f'{text}{space}{"+" if delta > 0 else "-"}{space}1'


def literal_step(text):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        size, signed, base, digits = match.groups()
        radix = {'b': 2, 'o': 8, 'd': 10, 'h': 16}[base.lower()]
        value = int(digits.replace('_', ''), radix)
        limit = 1 << int(size) if size else None
        new = value - 1 if value > 0 else value + 1
        if limit is not None and new >= limit:
            return None
        width = len(digits.replace('_', ''))
        body = {2: 'b', 8: 'o', 10: 'd', 16: 'x'}[radix]
        formatted = format(new, body)
        if radix != 10:
            formatted = formatted.zfill(width)
        if digits.isupper():
            formatted = formatted.upper()
        return f"{size}'{signed}{base}{formatted}"
    if re.fullmatch(r'\d[\d_]*', text):
        value = int(text.replace('_', ''))
        return str(value - 1 if value > 0 else value + 1)
    return None


def constant_text(tokens):
    return len(tokens) == 1 and tokens[0].kind == 'num' or \
        len(tokens) == 1 and tokens[0].kind == 'id' and tokens[0].text.isupper()


def sites(line, one_bit, loops=()):
    tokens = line.tokens
    code = line.code
    pairs = partners(tokens)
    mask = masked(tokens, pairs)
    found = {name: [] for name in OPERATORS}
    condition_reset = line.condition and any(
        t.text == 'i_rst_n' for t in tokens[line.condition[0]:line.condition[1]])
    span = range(len(tokens))
    if line.kind == 'label':
        label_end = line.label[1]
        span = range(label_end + 1, len(tokens))
        for index in range(line.label[0], label_end):
            if tokens[index].kind == 'num' and not mask[index]:
                step = literal_step(tokens[index].text)
                if step:
                    found['constant'].append([(tokens[index].start, tokens[index].end, step)])
    if line.kind == 'case':
        span = range(0)
    if line.condition and not has_signal(tokens[line.condition[0]:line.condition[1]], loops):
        return {}

    def edit(start, end, text):
        return [(tokens[start].start, tokens[end].end, text)]

    for index in span:
        token = tokens[index]
        if index == line.assign or mask[index] or condition_reset and \
                line.condition[0] <= index <= line.condition[1]:
            continue
        binary = token.text in BINARY and index > 0 and operand_end(tokens[index - 1])
        if binary and token.text in CHANGED:
            found['operator'].append(edit(index, index, CHANGED[token.text]))
        if binary and token.text in ORDERED:
            left = left_primary(tokens, pairs, index - 1)
            right = right_primary(tokens, pairs, index + 1)
            if left is not None and right is not None:
                before = tokens[left - 1].text if left > 0 else ''
                after = tokens[right + 1].text if right + 1 < len(tokens) else ''
                level = PRECEDENCE[token.text]
                before_binary = before in PRECEDENCE and left > 1 and operand_end(tokens[left - 2]) \
                    and left - 1 != line.assign
                after_binary = after in PRECEDENCE and right + 1 != line.assign
                if not (before_binary and PRECEDENCE[before] >= level) and \
                        not (after_binary and PRECEDENCE[after] > level):
                    left_text = code[tokens[left].start:tokens[index - 1].end]
                    right_text = code[tokens[index + 1].start:tokens[right].end]
                    if left_text != right_text and has_signal(tokens[left:index], loops) \
                            and has_signal(tokens[index + 1:right + 1], loops):
                        found['swap'].append([(tokens[left].start, tokens[index - 1].end, right_text),
                                              (tokens[index + 1].start, tokens[right].end, left_text)])
        if token.text == '!' and (index == 0 or not operand_end(tokens[index - 1])):
            right = right_primary(tokens, pairs, index + 1)
            if right is not None:
                found['invert'].append([(token.start, tokens[index + 1].start, '')])
        if token.kind == 'num':
            step = literal_step(token.text)
            if step:
                found['constant'].append(edit(index, index, step))
        if token.text == '?':
            start = line.assign + 1 if line.assign is not None else None
            if start is not None and start < index:
                end = right_primary(tokens, pairs, start)
                if end == index - 1:
                    cond = code[tokens[start].start:tokens[end].end]
                    simple = all(t.kind in ('id', 'num') or t.text in '.[]' for t in tokens[start:end + 1])
                    text = cond[1:] if cond.startswith('!') and right_primary(tokens, pairs, start + 1) == end \
                        else f'!{cond}' if tokens[start].text == '(' or simple else f'!({cond})'
                    found['invert'].append(edit(start, end, text))

    if line.condition and not condition_reset:
        opener, closer = line.condition
        cond = code[tokens[opener + 1].start:tokens[closer - 1].end]
        inner = right_primary(tokens, pairs, opener + 1)
        if tokens[opener + 1].text == '!' and inner == closer - 1:
            text = code[tokens[opener + 2].start:tokens[closer - 1].end]
        elif inner == closer - 1 and tokens[opener + 1].text not in UNARY:
            text = f'!{cond}'
        else:
            text = f'!({cond})'
        found['invert'].append(edit(opener + 1, closer - 1, text))
        for value in ("1'b0", "1'b1"):
            if cond != value:
                found['stuck'].append(edit(opener + 1, closer - 1, value))

    for opener, closer in selects(tokens, pairs):
        inside = tokens[opener + 1:closer]
        if not inside:
            continue
        words = [t.text for t in inside]
        body = code[inside[0].start:inside[-1].end]
        if words.count(':') == 1 and not any(w in ('+:', '-:', '?') for w in words):
            split = next(i for i, t in enumerate(inside) if t.text == ':')
            high = code[inside[0].start:inside[split - 1].end] if split > 0 else ''
            low = code[inside[split + 1].start:inside[-1].end] if split + 1 < len(inside) else ''
            if not high or not low:
                continue
            if low.strip() == '0':
                new_high = offset(high, -1)
                text = f'{new_high}:{low}' if new_high and new_high != low else None
            else:
                new_high, new_low = offset(high, -1), offset(low, -1)
                text = f'{new_high}:{new_low}' if new_high and new_low else None
        elif any(w in ('+:', '-:') for w in words):
            split = next(i for i, t in enumerate(inside) if t.text in ('+:', '-:'))
            if split == 0:
                continue
            base = code[inside[0].start:inside[split - 1].end]
            new_base = offset(base, 1 if base.strip() == '0' else -1)
            text = f'{new_base}{code[inside[split - 1].end:inside[-1].end]}' if new_base else None
        elif ':' not in words:
            if body.strip() in loops:
                continue
            text = offset(body, 1 if body.strip() == '0' else -1)
        else:
            text = None
        if text and text != body:
            found['select'].append([(inside[0].start, inside[-1].end, text)])

    if line.assign is not None and line.whole:
        rhs = tokens[line.assign + 1:-1]
        lhs_text = code[tokens[line.lvalue].start:tokens[line.assign - 1].end]
        rhs_text = code[rhs[0].start:rhs[-1].end] if rhs else ''
        if rhs and line.lhs in one_bit and not constant_text(rhs):
            for value in ("1'b0", "1'b1"):
                found['stuck'].append([(rhs[0].start, rhs[-1].end, value)])
        if line.reset and tokens[line.assign].text == '<=' and rhs and rhs_text != lhs_text:
            found['reset'].append([(rhs[0].start, rhs[-1].end, lhs_text)])
    unique = {}
    for name, entries in found.items():
        seen = {}
        for entry in entries:
            seen.setdefault(apply_edits(line.raw, entry), entry)
        seen.pop(line.raw, None)
        if seen:
            unique[name] = list(seen.values())
    return unique


def apply_edits(raw, edits):
    text = raw
    for start, end, new in sorted(edits, reverse=True):
        text = text[:start] + new + text[end:]
    return text


def classify(line, one_bit):
    if line.kind in ('if', 'case') or line.kind == 'label' and line.assign is None:
        return 'control'
    name = line.lhs or ''
    if name in one_bit or CONTROL_NAME.search(re.sub(r'_(r|nxt|q|d)$', '', name)):
        return 'control'
    if line.assign is not None:
        tokens = line.tokens[line.assign + 1:]
        lhs = [t.text for t in line.tokens[line.lvalue:line.assign]]
        texts = [t.text for t in tokens]
        if len(texts) == len(lhs) + 3 and texts[:len(lhs)] == lhs and texts[len(lhs)] in ('+', '-') \
                and tokens[-2].kind == 'num' and texts[-1] == ';':
            return 'control'
        pairs = partners(tokens)
        while tokens and tokens[0].text == '(' and pairs.get(0) == len(tokens) - 2:
            tokens = tokens[1:-2] + tokens[-1:]
            pairs = partners(tokens)
        level = 0
        top = []
        for token in tokens:
            if token.text in OPENING:
                level += 1
            elif token.text in (')', ']', '}'):
                level -= 1
            elif level == 0:
                top.append(token.text)
        if '?' not in top and (set(top) & {'&&', '||', '==', '!=', '<', '<=', '>', '>='} or top[:1] == ['!']):
            return 'control'
    return 'datapath'


# file lists

def expand_list(root, name, seen=None):
    seen = seen or set()
    entries = []
    for raw in (root / name).read_text().splitlines():
        entry = raw.split('//')[0].strip()
        if not entry:
            continue
        if entry.startswith('-f '):
            nested = entry[3:].strip()
            if nested not in seen:
                seen.add(nested)
                entries.extend(expand_list(root, nested, seen))
        else:
            entries.append(entry)
    return entries


def relocate(entries, prefix):
    moved = []
    for entry in entries:
        for lead in ('+incdir+', '-I', ''):
            if entry.startswith(lead + 'rtl/'):
                entry = lead + prefix + '/' + entry[len(lead):]
                break
        moved.append(entry)
    return moved


# shuf

def shuffled(items, seed, label, scratch):
    items = list(items)
    if len(items) < 2:
        return items
    scratch.mkdir(parents=True, exist_ok=True)
    digest = hashlib.sha256(label.encode()).hexdigest()[:16]
    source = scratch / f'{digest}.rand'
    with open(source, 'wb') as handle:
        for block in range(2048):
            handle.write(hashlib.sha256(f'{seed}\0{label}\0{block}'.encode()).digest())
    order = subprocess.run(['shuf', f'--random-source={source}'], input=''.join(
        f'{i}\n' for i in range(len(items))), capture_output=True, text=True, check=True).stdout.split()
    source.unlink()
    if sorted(map(int, order)) != list(range(len(items))):
        raise SystemExit('mutants: shuf returned an incomplete permutation')
    return [items[int(i)] for i in order]


# table

def read_table(path):
    if not path.exists():
        raise SystemExit(f'mutants: {path} does not exist, draw it first')
    with open(path, newline='') as handle:
        reader = csv.DictReader(handle)
        if tuple(reader.fieldnames or ()) != COLUMNS:
            raise SystemExit(f'mutants: {path} must have the columns {",".join(COLUMNS)}')
        rows = list(reader)
    if any(None in row.values() or None in row for row in rows):
        raise SystemExit(f'mutants: {path} has a row with a wrong number of fields')
    ids = [row['id'] for row in rows]
    if len(set(ids)) != len(ids):
        raise SystemExit(f'mutants: {path} repeats an id')
    waived = [row['id'] for row in rows if row['waiver'].strip()]
    if len(waived) > MAX_WAIVERS:
        raise SystemExit(f'mutants: {len(waived)} waived rows ({" ".join(waived)}), at most {MAX_WAIVERS}')
    for row in rows:
        if row['unit'] not in UNITS or row['test'] != UNIT_TESTS.get(row['unit'], 'test-top'):
            raise SystemExit(f'mutants: row {row["id"]} names a wrong unit or test')
        if row['old'] == row['new'] or not row['line'].isdigit():
            raise SystemExit(f'mutants: row {row["id"]} is malformed')
    return rows


def candidates(root, unit, list_name):
    compiled = set(expand_list(root, list_name))
    found = []
    for path in sorted((root / 'rtl' / unit).glob('*.sv')):
        relative = path.relative_to(root).as_posix()
        if relative not in compiled:
            continue
        lines, one_bit, loops = scan(path)
        for line in lines:
            if line.kind in (None, 'skip', 'structure'):
                continue
            options = sites(line, one_bit, loops)
            if options:
                found.append((relative, line, classify(line, one_bit), options))
    return found


def draw(args):
    root = args.root.resolve()
    table = root / args.table
    old_rows = []
    if table.exists():
        if not args.add:
            raise SystemExit(f'mutants: {args.table} exists, later draws only add rows (use --add)')
        old_rows = read_table(table)
        if any(row['seed'] == args.seed for row in old_rows):
            raise SystemExit(f'mutants: seed {args.seed} was used before, give a new one')
    elif args.add:
        raise SystemExit(f'mutants: {args.table} does not exist yet')
    scratch = args.build / 'draw'
    shutil.rmtree(scratch, ignore_errors=True)
    taken = {(row['file'], row['old']) for row in old_rows}

    pool = {'control': {}, 'datapath': {}}
    for unit in UNITS:
        for relative, line, cls, options in candidates(root, unit, args.rtl_list):
            if (relative, line.raw.strip()) not in taken:
                pool[cls].setdefault(unit, []).append((relative, line, options))
    units = shuffled([u for u in UNITS if pool['control'].get(u) or pool['datapath'].get(u)],
                     args.seed, 'units', scratch)
    if not units:
        raise SystemExit('mutants: no candidate lines under rtl/')

    control = (args.count + 1) // 2
    quota = {'control': {}, 'datapath': {}}
    turn = 0
    for cls, wanted in (('control', control), ('datapath', args.count - control)):
        while wanted:
            if not any(quota[cls].get(u, 0) < len(pool[cls].get(u, [])) for u in units):
                raise SystemExit(f'mutants: too few {cls} lines for {args.count} rows')
            unit = units[turn % len(units)]
            turn += 1
            if quota[cls].get(unit, 0) < len(pool[cls].get(unit, [])):
                quota[cls][unit] = quota[cls].get(unit, 0) + 1
                wanted -= 1

    picked = []
    for cls in ('control', 'datapath'):
        for unit, count in quota[cls].items():
            for relative, line, options in shuffled(pool[cls][unit], args.seed, f'{cls}/{unit}', scratch)[:count]:
                picked.append((UNITS.index(unit), relative, line.number, unit, cls, line, options))
    picked.sort(key=lambda item: item[:3])

    next_id = 1 + max((int(row['id'][1:]) for row in old_rows), default=0)
    rows = []
    for _, relative, number, unit, cls, line, options in picked:
        where = f'{relative}:{number}'
        operator = shuffled([name for name in OPERATORS if name in options], args.seed, where + '/operator',
                            scratch)[0]
        edits = shuffled(options[operator], args.seed, where + '/site', scratch)[0]
        rows.append({
            'id': f'm{next_id:02d}', 'unit': unit, 'file': relative, 'line': str(number), 'class': cls,
            'operator': operator, 'old': line.raw.strip(), 'new': apply_edits(line.raw, edits).strip(),
            'test': UNIT_TESTS.get(unit, 'test-top'), 'seed': args.seed, 'proof': '', 'waiver': '',
        })
        next_id += 1

    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, 'a', newline='') as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator='\n')
        if not old_rows:
            writer.writeheader()
        writer.writerows(rows)
    for row in rows:
        print(f'{row["id"]} {row["unit"]} {row["class"]} {row["operator"]} {row["file"]}:{row["line"]}')
    print(f'{len(rows)} rows added to {args.table}')


# run

def call(command, cwd, log, timeout):
    # The outer make's flags are dropped so that the inner make neither joins its jobserver nor
    # inherits its command-line variables.
    environment = {k: v for k, v in os.environ.items() if k not in ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL',
                                                                     'MAKEOVERRIDES')}
    started = time.monotonic()
    with open(log, 'w') as handle:
        handle.write(' '.join(command) + '\n')
        handle.flush()
        # own session, so that a time-out stops the simulator under make as well
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
            status = None
            for stop in (signal.SIGTERM, signal.SIGKILL):
                try:
                    os.killpg(process.pid, stop)
                    process.wait(timeout=20)
                    break
                except (ProcessLookupError, subprocess.TimeoutExpired):
                    pass
            process.wait()
    return status, timed_out, time.monotonic() - started


def make_step(test, work):
    if test == 'test-top':
        build = 'tb-build'
        variables = [f'TB_RTL_F={work["list"]}', f'TB_BUILD={work["abs"]}/tb']
    else:
        unit = test[len('test-unit-'):]
        build = f'{work["abs"]}/unit/{unit}/obj/Vtb_{unit}'
        variables = ['UNIT_COMMON=', f'UNIT_RTL_{unit}=-f {work["list"]}', f'UNIT_BUILD={work["abs"]}/unit']
    return build, variables


def locate(lines, row):
    number = int(row['line'])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row['old']:
        return number, ''
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row['old']]
    if len(matches) == 1:
        return matches[0], f'moved to line {matches[0]}'
    return None, 'line is gone' if not matches else f'line matches {len(matches)} lines'


def evidence(work, output):
    text = output
    for log in sorted(work.rglob('sim.log')):
        text += '\n' + log.read_text(errors='replace')
    match = KILL_EVIDENCE.search(text)
    if not match:
        return None
    start = text.rfind('\n', 0, match.start()) + 1
    end = text.find('\n', match.end())
    return text[start:end if end >= 0 else None].strip()[:120]


def run_one(args, root, row):
    name = row['id']
    work_dir = args.build / name
    shutil.rmtree(work_dir, ignore_errors=True)
    work_dir.mkdir(parents=True)
    shutil.copytree(root / 'rtl', work_dir / 'rtl', symlinks=True)
    prefix = os.path.relpath(work_dir, root)
    test = row['test']
    result = {'id': name, 'unit': row.get('unit', '-'), 'test': test, 'seconds': 0.0, 'detail': ''}

    mutated = None
    if row.get('file'):
        target = work_dir / row['file']
        lines = target.read_text().splitlines(keepends=True) if target.exists() else []
        number, note = locate([line.rstrip('\n') for line in lines], row)
        if number is None:
            return dict(result, verdict='gone', detail=note)
        original = lines[number - 1]
        indent = original[:len(original) - len(original.lstrip())]
        lines[number - 1] = indent + row['new'] + '\n'
        target.write_text(''.join(lines))
        mutated = row['file']
        result['detail'] = note

    entries = expand_list(root, args.rtl_list)
    if test != 'test-top':
        unit = test[len('test-unit-'):]
        entries = [e for e in entries if e.startswith(('rtl/pkg/', 'rtl/common/', f'rtl/{unit}/'))]
    (work_dir / 'rtl.f').write_text('\n'.join(relocate(entries, prefix)) + '\n')
    work = {'abs': str(work_dir), 'list': f'{prefix}/rtl.f'}
    build, variables = make_step(test, work)
    make = shlex.split(args.make) + ['-C', str(root), '--no-print-directory']

    status, timed_out, seconds = call(make + [build] + variables, root, work_dir / 'build.log', args.timeout)
    result['seconds'] = seconds
    if timed_out:
        return dict(result, verdict='timed out', detail=f'build past {args.timeout} s')
    if status != 0:
        return dict(result, verdict='not built', detail=last_error(work_dir / 'build.log'))
    # Verilator's dependency file names every source it read, so it shows whether the build took
    # the copy or fell back to the product files.
    if mutated:
        compiled = ' '.join(p.read_text(errors='replace') for p in work_dir.rglob('*__ver.d'))
        if f'{prefix}/{mutated}' not in compiled and str(work_dir / mutated) not in compiled:
            return dict(result, verdict='error', detail='the build did not compile the mutated copy')

    status, timed_out, seconds = call(make + [test] + variables, root, work_dir / 'test.log', args.timeout)
    result['seconds'] += seconds
    output = (work_dir / 'test.log').read_text(errors='replace')
    if timed_out:
        return dict(result, verdict='timed out', detail=f'test past {args.timeout} s')
    if status == 0 and row.get('proof', '').strip():
        return prove(args, root, row, work_dir, entries, result)
    if status == 0:
        verdict = 'waived' if row.get('waiver', '').strip() else 'survived'
        notes = [row.get('waiver', '').strip(), result['detail']]
        return dict(result, verdict=verdict, detail=', '.join(note for note in notes if note))
    found = evidence(work_dir, output)
    if found:
        return dict(result, verdict='killed', detail=found)
    return dict(result, verdict='error', detail='test failed without a failed check, assertion or watchdog')


def prove(args, root, row, work_dir, entries, result):
    entries = [e for e in entries if e.endswith(('.sv', '.v'))]
    (work_dir / 'gold.f').write_text(''.join(f'{root / e}\n' for e in entries))
    (work_dir / 'gate.f').write_text(''.join(f'{work_dir / e}\n' for e in entries))
    # wrappers named <id>_*.sv beside the proof are read from the work folder
    proof = root / row['proof']
    for extra in proof.parent.glob(f"{row['id']}_*.sv"):
        shutil.copy(extra, work_dir / extra.name)
    command = ['eqy', '-f', '-d', str(work_dir / 'proof'), str(root / row['proof'])]
    status, timed_out, seconds = call(command, work_dir, work_dir / 'proof.log', args.timeout)
    result['seconds'] += seconds
    if timed_out:
        return dict(result, verdict='timed out', detail=f'eqy past {args.timeout} s')
    if status == 0:
        return dict(result, verdict='equivalent', detail=f'proved by {row["proof"]}')
    return dict(result, verdict='survived', detail=f'eqy on {row["proof"]} failed, see proof.log')


def last_error(log):
    lines = [line.strip() for line in log.read_text(errors='replace').splitlines()[1:] if line.strip()]
    errors = [line for line in lines if line.startswith('%Error')]
    return (errors[0] if errors else lines[-1] if lines else 'no output')[:120]


def committed(root, table):
    try:
        tracked = subprocess.run(['git', '-C', str(root), 'ls-files', '--error-unmatch', table],
                                 capture_output=True).returncode == 0
        clean = subprocess.run(['git', '-C', str(root), 'diff', '--quiet', 'HEAD', '--', table],
                               capture_output=True).returncode == 0
    except OSError:
        return False
    return tracked and clean


def run(args):
    root = args.root.resolve()
    rows = read_table(root / args.table)
    if not args.allow_uncommitted and not committed(root, args.table):
        raise SystemExit(f'mutants: {args.table} must be committed, unchanged, before any run')
    units = args.units.split()
    ids = args.ids.split()
    unknown = [u for u in units if u not in UNITS] + [i for i in ids if i not in {r['id'] for r in rows}]
    if unknown:
        raise SystemExit(f'mutants: unknown unit or id: {" ".join(unknown)}')
    chosen = [r for r in rows if (not units or r['unit'] in units) and (not ids or r['id'] in ids)]
    if not chosen:
        raise SystemExit('mutants: no rows selected')
    args.build.mkdir(parents=True, exist_ok=True)

    # unmutated baseline for every test used
    tests = sorted({row['test'] for row in chosen})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = dict(zip(tests, pool.map(
            lambda test: run_one(args, root, {'id': f'baseline-{test}', 'test': test}), tests)))
    broken = {test for test, result in baselines.items() if result['verdict'] != 'survived'}
    for test in tests:
        result = baselines[test]
        state = 'passes' if test not in broken else f'fails, {result["verdict"]}: {result["detail"]}'
        print(f'baseline {test} {state} ({result["seconds"]:.0f} s)', flush=True)

    report = threading.Lock()

    def one(row):
        if row['test'] in broken:
            result = {'id': row['id'], 'unit': row['unit'], 'test': row['test'], 'seconds': 0.0,
                      'verdict': 'error', 'detail': f'{row["test"]} fails without the mutant'}
        else:
            result = run_one(args, root, row)
        with report:
            sys.stdout.write(f'{result["id"]} {result["unit"]} {result["test"]} {result["verdict"]} '
                             f'{result["seconds"]:.0f} s {result["detail"]}\n')
            sys.stdout.flush()
        return result

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, chosen))

    passed = sum(result['verdict'] in PASSING for result in results)
    excused = [f'{sum(r["verdict"] == verdict for r in results)} {verdict}' for verdict in EXCUSED
               if any(r['verdict'] == verdict for r in results)]
    failed = len(results) - passed - sum(result['verdict'] in EXCUSED for result in results)
    summary = f'{passed} passed, {failed} failed'
    with open(args.build / 'results.txt', 'w') as handle:
        handle.write(f'{"id":<6} {"unit":<9} {"test":<19} {"verdict":<10} {"seconds":>7}  detail\n')
        for result in results:
            handle.write(f'{result["id"]:<6} {result["unit"]:<9} {result["test"]:<19} {result["verdict"]:<10} '
                         f'{result["seconds"]:>7.0f}  {result["detail"]}\n')
        for line in excused:
            handle.write(line + '\n')
        handle.write(summary + '\n')
    for line in excused:
        print(line)
    print(summary)
    return 0 if failed == 0 and passed > 0 else 1


def main():
    parser = argparse.ArgumentParser(prog='mutants.py')
    parser.add_argument('--root', type=Path, default=Path(__file__).resolve().parent.parent)
    parser.add_argument('--table', default='dv/mutants.csv')
    parser.add_argument('--build', type=Path)
    parser.add_argument('--rtl-list', default='rtl/cuwb.f')
    commands = parser.add_subparsers(dest='command', required=True)

    drawing = commands.add_parser('draw')
    drawing.add_argument('--seed', required=True)
    drawing.add_argument('--count', type=int, default=30)
    drawing.add_argument('--add', action='store_true')

    running = commands.add_parser('run')
    running.add_argument('--units', default='')
    running.add_argument('--ids', default='')
    running.add_argument('--timeout', type=int, default=1800)
    running.add_argument('--jobs', type=int, default=1)
    running.add_argument('--make', default='make')
    running.add_argument('--allow-uncommitted', action='store_true')

    args = parser.parse_args()
    args.build = (args.build or args.root / 'build' / 'mutants').resolve()
    if args.command == 'draw':
        draw(args)
        return 0
    return run(args)


if __name__ == '__main__':
    sys.exit(main())
