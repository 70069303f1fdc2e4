[gold]
read_slang -D SYNTHESIS --allow-toplevel-iface-ports --top {top} {parameters} -f {gold_list}
prep -top {top}

[gate]
read_slang -D SYNTHESIS --allow-toplevel-iface-ports --top {top} {parameters} -f {gate_list}
prep -top {top}

# Group the outputs to keep the number of solver runs small
[collect *]
group *

[strategy formal]
use sby
depth {depth}
engine smtbmc yices
