(define-sort lg_uf_a () (_ BitVec 24))
(define-sort lg_uf_b () (_ BitVec 12))
(declare-fun lg_uf_mul_24x12 (lg_uf_a lg_uf_b) (_ BitVec 36))
%%
