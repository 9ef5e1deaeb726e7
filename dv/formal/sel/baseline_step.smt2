; ============================================================================
; baseline_step.smt2 : identity behind the supervisor's baseline step
; ============================================================================

; A is the 20-bit baseline accumulator, S the 12-bit sample and k the filter
; shift (1 to 8), all 21 bits wide as in the RTL sum. The step
; A + ((S * 256 - A) >>> k) equals A + (S * 256 >> k) - (A >> k) - (A mod 2^k != 0)
; for every value, so no counterexample exists (unsat).

(declare-const A (_ BitVec 20))
(declare-const S (_ BitVec 12))
(declare-const k (_ BitVec 21))
(assert (bvuge k (_ bv1 21)))
(assert (bvule k (_ bv8 21)))

(define-fun baseline () (_ BitVec 21) ((_ zero_extend 1) A))
(define-fun sample () (_ BitVec 21) (bvshl ((_ zero_extend 9) S) (_ bv8 21)))

; Subtract, arithmetic shift and add in a row
(define-fun step_serial () (_ BitVec 21)
  (bvadd baseline (bvashr (bvsub sample baseline) k)))

; Shifts first, then one sum
(define-fun rounds () (_ BitVec 21)
  (ite (= (bvand baseline (bvsub (bvshl (_ bv1 21) k) (_ bv1 21))) (_ bv0 21)) (_ bv0 21) (_ bv1 21)))
(define-fun step_sum () (_ BitVec 21)
  (bvsub (bvsub (bvadd baseline (bvlshr sample k)) (bvlshr baseline k)) rounds))

(assert (not (= step_serial step_sum)))
(check-sat)
