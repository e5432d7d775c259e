#!/usr/bin/env bash
# usage: prove.sh ID VARIANT
#
# Equivalence proof of a row noted as equivalent. Exit 0 only when eqy proves
# every partition equal.
#
# The rows m17 and m24 set log_h to all ones instead of zero, and that value
# reaches nothing but the log_h input of the unit's fk_ingest_gf_scale. Their
# proof is that the scaler gives the same vector for log_h zero and all ones,
# alpha^(Q-1) being 1, for every input and the width of the unit's instance.
# The stages inside the scaler differ, so only its ports are matched.
# A proof of the whole store did not finish, its bank being too large.

set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${MUT_BUILD:-$root/build/mut}
id=$1
variant=$2
work=$build/prove/$id-$variant

case "$id" in
  m17) width=LLR_W ;;
  m24) width=METRIC_W ;;
  *)
    echo "prove: no proof is set up for $id"
    exit 1
    ;;
esac

rm -rf "$work"
mkdir -p "$work"
for side in gold gate; do
  value=\'0
  [[ $side == gate ]] && value=\'1
  cat >"$work/$side.sv" <<EOT
module scale_proof
  import fk_cfg_pkg::*;
  import fk_pkg::*;
(
    input  logic [Q-1:0][$width-1:0] vec_in,
    output logic [Q-1:0][$width-1:0] vec_out
);
  fk_ingest_gf_scale #(.WIDTH($width)) u_scale (.vec_in(vec_in), .log_h(sym_t'($value)), .vec_out(vec_out));
endmodule
EOT
done

sources="$root/rtl/cfg/fk_cfg_${variant}_pkg.sv $root/rtl/fk_pkg.sv $root/rtl/fk_ingest_gf_scale.sv"
cat >"$work/proof.eqy" <<EOT
[gold]
read_slang --top scale_proof $sources gold.sv
prep -flatten -top scale_proof
rename -hide w:u_scale.*

[gate]
read_slang --top scale_proof $sources gate.sv
prep -flatten -top scale_proof
rename -hide w:u_scale.*

[strategy sat]
use sat
depth 1
EOT

(cd "$work" && timeout "${MUT_PROVE_LIMIT:-600}" eqy -f proof.eqy >proof.log 2>&1)
rc=$?
if [[ $rc -eq 0 ]] && grep -q 'Successfully proved designs equivalent' "$work/proof.log"; then
  echo "prove: $id on $variant equivalent"
  exit 0
fi
tail -5 "$work/proof.log"
echo "prove: $id on $variant not proved (exit $rc)"
exit 1
