	.file	"sch_model.cpp"
	.text
	.type	_ZN12_GLOBAL__N_110rate_validEii, @function
_ZN12_GLOBAL__N_110rate_validEii:
.LFB2730:
	.cfi_startproc
	cmpl	$8, %edi
	je	.L5
.L2:
	cmpl	$10, %edi
	sete	%al
	cmpl	$10, %esi
	sete	%dl
	andl	%edx, %eax
.L1:
	ret
.L5:
	leal	-6(%rsi), %edx
	movl	$1, %eax
	testl	$-3, %edx
	je	.L1
	jmp	.L2
	.cfi_endproc
.LFE2730:
	.size	_ZN12_GLOBAL__N_110rate_validEii, .-_ZN12_GLOBAL__N_110rate_validEii
	.type	_ZN12_GLOBAL__N_111make_formatERK9SchConfig, @function
_ZN12_GLOBAL__N_111make_formatERK9SchConfig:
.LFB2732:
	.cfi_startproc
	movq	%rdi, %rax
	movq	%rsi, %r8
	pxor	%xmm0, %xmm0
	movups	%xmm0, 72(%rdi)
	movups	%xmm0, 88(%rdi)
	movups	%xmm0, 104(%rdi)
	movups	%xmm0, 116(%rdi)
	movl	16(%rsi), %esi
	movl	%esi, (%rdi)
	movl	20(%r8), %edi
	movl	%edi, 4(%rax)
	leal	-1(%rsi,%rsi), %edx
	movl	%edx, 8(%rax)
	movl	$1, %edx
	movl	%edx, %r9d
	movl	%esi, %ecx
	sall	%cl, %r9d
	leal	-1(%r9), %r10d
	movl	%edx, %r11d
	subl	%r9d, %r11d
	movl	%esi, 12(%rax)
	movl	$0, 24(%rax)
	movl	%r10d, 36(%rax)
	leal	-1(%rsi), %ecx
	sall	%cl, %edx
	movl	%edx, 48(%rax)
	movl	$0, 60(%rax)
	leal	1(%rsi), %edx
	movl	%edx, 16(%rax)
	movl	%r11d, 28(%rax)
	movl	%r10d, 40(%rax)
	movl	$0, 52(%rax)
	movl	%r9d, 64(%rax)
	movl	%edx, 20(%rax)
	movl	%r11d, 32(%rax)
	movl	%r10d, 44(%rax)
	movl	$0, 56(%rax)
	movl	%r9d, 68(%rax)
	cmpl	$8, %esi
	sete	%dl
	cmpl	$6, %edi
	jne	.L7
	testb	%dl, %dl
	je	.L7
	movl	$2, 72(%rax)
	movl	$1, 76(%rax)
	movl	$1, 80(%rax)
.L8:
	leal	4(%rsi), %edx
	movl	%edx, 84(%rax)
	leal	48(,%rsi,4), %ecx
	movl	%ecx, 88(%rax)
	movl	76(%rax), %edx
	addl	72(%rax), %edx
	addl	80(%rax), %edx
	sall	$4, %edx
	addl	$3, %edx
	movl	%edx, 92(%rax)
	leal	(%rsi,%rsi,2), %esi
	leal	24(%rsi,%rsi), %r9d
	movl	%r9d, 96(%rax)
	cmpl	%r9d, %edx
	cmovl	%r9d, %edx
	movl	%edx, 100(%rax)
	leal	255(%rcx,%rcx,2), %edx
	movl	%edx, 104(%rax)
	movl	8(%r8), %edx
	imull	12(%r8), %edx
	imull	%edi, %edx
	movl	%edx, 108(%rax)
	movslq	%edx, %rcx
	imulq	$715827883, %rcx, %rcx
	sarq	$35, %rcx
	movl	%edx, %r8d
	sarl	$31, %r8d
	subl	%r8d, %ecx
	movl	%ecx, 112(%rax)
	leal	254(%rdx), %ecx
	addl	$127, %edx
	cmovs	%ecx, %edx
	sarl	$7, %edx
	sall	$4, %edx
	movl	%edx, 116(%rax)
	movl	%edi, %edx
	sall	$4, %edx
	movl	%edx, 120(%rax)
	addl	$2, %esi
	sall	$4, %esi
	movl	%esi, 124(%rax)
	leal	(%rdi,%rdi,2), %edx
	sall	$4, %edx
	movl	%edx, 128(%rax)
	ret
.L7:
	cmpl	$8, %edi
	jne	.L9
	testb	%dl, %dl
	je	.L9
	movl	$3, 72(%rax)
	movl	$1, 76(%rax)
	movl	$2, 80(%rax)
	jmp	.L8
.L9:
	cmpl	$10, %esi
	jne	.L8
	cmpl	$10, %edi
	jne	.L8
	movl	$4, 72(%rax)
	movl	$1, 76(%rax)
	movl	$2, 80(%rax)
	jmp	.L8
	.cfi_endproc
.LFE2732:
	.size	_ZN12_GLOBAL__N_111make_formatERK9SchConfig, .-_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	.type	_ZN12_GLOBAL__N_115to_signed_levelEi, @function
_ZN12_GLOBAL__N_115to_signed_levelEi:
.LFB2740:
	.cfi_startproc
	movl	%edi, %eax
	sarl	%eax
	testb	$1, %dil
	je	.L10
	leal	1(%rdi), %eax
	sarl	%eax
	negl	%eax
.L10:
	ret
	.cfi_endproc
.LFE2740:
	.size	_ZN12_GLOBAL__N_115to_signed_levelEi, .-_ZN12_GLOBAL__N_115to_signed_levelEi
	.align 2
	.type	_ZNK12_GLOBAL__N_15Slice17transform_inverseERNS_5BlockE, @function
_ZNK12_GLOBAL__N_15Slice17transform_inverseERNS_5BlockE:
.LFB2796:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$216, %rsp
	.cfi_def_cfa_offset 272
	movq	%rsi, %rbx
	movl	$0, %ebp
	leaq	176(%rsp), %r13
	movq	%r13, %r9
	movq	%rdi, %r13
	jmp	.L26
.L38:
	movq	0(%r13), %rax
	movslq	76(%rsp), %rdx
	movl	48(%rax,%rdx,4), %r12d
	jmp	.L15
.L36:
	movq	32(%rax), %rdi
	addq	(%rax), %rdi
.L21:
	movq	%rdi, (%r10)
	addq	$8, %r10
	addq	$8, %rax
	cmpq	%rax, %r9
	je	.L35
.L22:
	testl	%edx, %edx
	je	.L36
	movq	(%rax), %rdi
	subq	32(%rax), %rdi
	jmp	.L21
.L35:
	movq	88(%rsp), %rbx
	leaq	(%rbx,%rbx), %r15
	movq	%r15, %rax
	addq	80(%rsp), %rax
	movq	96(%rsp), %rdi
	movq	104(%rsp), %r10
	leaq	(%rax,%rdi), %rbp
	addq	%r10, %rbp
	movq	%rbp, 112(%rsp)
	subq	%rbx, %rax
	leaq	(%r10,%r10), %r14
	movq	%rax, %rbp
	subq	%rdi, %rbp
	subq	%r14, %rbp
	movq	%rbp, 120(%rsp)
	subq	%r15, %rax
	movq	%rax, %rbp
	subq	%rdi, %rbp
	addq	%r14, %rbp
	movq	%rbp, 128(%rsp)
	subq	%rbx, %rax
	addq	%rdi, %rax
	subq	%r10, %rax
	movq	%rax, 136(%rsp)
	movl	$0, %edi
.L23:
	movq	0(%r13), %r10
	movq	112(%rsp,%rdi,8), %rax
	addq	$32768, %rax
	sarq	$16, %rax
	addq	%r12, %rax
	movslq	8(%r10,%r8,4), %rbx
	cmpq	%rbx, %rax
	cmovl	%rbx, %rax
	movslq	4(%r10,%rsi,4), %r10
	cmpq	%r10, %rax
	cmovg	%r10, %rax
	movl	%eax, 208(%rcx,%rdi,4)
	addq	$1, %rdi
	cmpq	$4, %rdi
	jne	.L23
	addl	$1, %edx
	addq	$32, %rcx
	cmpl	$2, %edx
	je	.L24
.L19:
	leaq	80(%rsp), %r10
	leaq	144(%rsp), %rax
	jmp	.L22
.L24:
	movl	72(%rsp), %r15d
	movl	8(%rsp), %edi
	movq	16(%rsp), %rbx
	addl	$1, %edi
	addq	$16, %rbx
	addq	$4, %r11
	cmpl	$2, %edi
	je	.L37
.L25:
	movl	156(%r13), %eax
	testl	%eax, %eax
	je	.L38
	movq	48(%rsp), %rcx
	movq	32(%r13,%rcx), %rcx
	leal	-1(%rax,%rax), %edx
	movslq	%edx, %rdx
	movslq	16(%r13), %rax
	imulq	%rax, %rdx
	movl	160(%r13), %eax
	leal	(%rax,%rdi,4), %eax
	cltq
	addq	%rax, %rdx
	salq	$2, %rdx
	leaq	(%rcx,%rdx), %rax
	leaq	16(%rcx,%rdx), %rcx
	movl	$0, %edx
.L16:
	addl	(%rax), %edx
	movl	%edx, %r12d
	addq	$4, %rax
	cmpq	%rcx, %rax
	jne	.L16
	addl	$2, %r12d
	sarl	$2, %r12d
.L15:
	movq	%r11, %r14
	movl	$0, %ebp
	movl	%edi, 72(%rsp)
	movq	%r9, 8(%rsp)
	movl	%r12d, 16(%rsp)
	movq	%r11, 24(%rsp)
	movq	%r8, 32(%rsp)
	movq	%rsi, 40(%rsp)
.L18:
	movl	%ebp, %eax
	andl	$1, %eax
	cmpl	$1, %eax
	sbbq	%r12, %r12
	andl	$8516, %r12d
	addq	$14654, %r12
	movl	16(%r14), %edi
	call	_ZN12_GLOBAL__N_115to_signed_levelEi
	cltq
	imulq	%r12, %rax
	movl	%r15d, %ecx
	salq	%cl, %rax
	movq	%rax, 144(%rsp,%rbp,8)
	movl	24(%r14), %edi
	call	_ZN12_GLOBAL__N_115to_signed_levelEi
	cltq
	imulq	%r12, %rax
	movl	%r15d, %ecx
	salq	%cl, %rax
	movq	%rax, 176(%rsp,%rbp,8)
	addq	$1, %rbp
	addq	$16, %r14
	cmpq	$4, %rbp
	jne	.L18
	movl	72(%rsp), %edi
	movq	8(%rsp), %r9
	movl	16(%rsp), %r12d
	movq	24(%rsp), %r11
	movq	32(%rsp), %r8
	movq	40(%rsp), %rsi
	movq	%rbx, %rcx
	movl	$0, %edx
	movslq	%r12d, %r12
	movl	%r15d, 72(%rsp)
	movl	%edi, 8(%rsp)
	movq	%rbx, 16(%rsp)
	jmp	.L19
.L37:
	movq	56(%rsp), %rbp
	movq	64(%rsp), %rbx
	addq	$1, %rbp
	addq	$64, %rbx
	cmpq	$3, %rbp
	je	.L39
.L26:
	movl	%ebp, 76(%rsp)
	movl	168(%r13,%rbp,4), %r15d
	leaq	0(%rbp,%rbp,2), %rax
	salq	$3, %rax
	movq	%rax, 48(%rsp)
	movq	%rbx, %r11
	movl	$0, %edi
	movslq	%ebp, %rsi
	leaq	4(%rsi), %r8
	addq	$8, %rsi
	movq	%rbp, 56(%rsp)
	movq	%rbx, 64(%rsp)
	jmp	.L25
.L39:
	addq	$216, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2796:
	.size	_ZNK12_GLOBAL__N_15Slice17transform_inverseERNS_5BlockE, .-_ZNK12_GLOBAL__N_15Slice17transform_inverseERNS_5BlockE
	.type	_ZN12_GLOBAL__N_112step_lengthsERK9BlockInfoPA4_i, @function
_ZN12_GLOBAL__N_112step_lengthsERK9BlockInfoPA4_i:
.LFB2804:
	.cfi_startproc
	leaq	36(%rdi), %rax
	movl	$0, %edx
	movl	$0, %r8d
	jmp	.L42
.L41:
	movl	%ecx, (%rsi)
	movl	(%rax), %ecx
	movl	%ecx, 4(%rsi)
	movl	16(%rax), %ecx
	movl	%ecx, 8(%rsi)
	movl	32(%rax), %ecx
	movl	%ecx, 12(%rsi)
	addl	$1, %edx
	addq	$16, %rsi
	addq	$4, %rax
	cmpl	$4, %edx
	je	.L45
.L42:
	movl	%r8d, %ecx
	testl	%edx, %edx
	jne	.L41
	movl	32(%rdi), %ecx
	jmp	.L41
.L45:
	ret
	.cfi_endproc
.LFE2804:
	.size	_ZN12_GLOBAL__N_112step_lengthsERK9BlockInfoPA4_i, .-_ZN12_GLOBAL__N_112step_lengthsERK9BlockInfoPA4_i
	.align 2
	.type	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED2Ev, @function
_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED2Ev:
.LFB4953:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	16+_ZTVNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEEE(%rip), %rax
	movq	%rax, (%rdi)
	call	_ZNSt6thread6_StateD2Ev@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4953:
	.size	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED2Ev, .-_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED2Ev
	.set	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED1Ev,_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED2Ev
	.align 2
	.type	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED0Ev, @function
_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED0Ev:
.LFB4955:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	leaq	16+_ZTVNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEEE(%rip), %rax
	movq	%rax, (%rdi)
	call	_ZNSt6thread6_StateD2Ev@PLT
	movl	$48, %esi
	movq	%rbx, %rdi
	call	_ZdlPvm@PLT
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4955:
	.size	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED0Ev, .-_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_encode_traceRK9SchConfigRKSt6vectorIjSaIjEERS8_IhSaIhEEPS8_I9BlockInfoSaISG_EEPS8_I11SchEncTraceSaISK_EEEUliE_EEvS7_iT_EUlvE_EEEEED0Ev
	.align 2
	.type	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED2Ev, @function
_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED2Ev:
.LFB4949:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	16+_ZTVNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEEE(%rip), %rax
	movq	%rax, (%rdi)
	call	_ZNSt6thread6_StateD2Ev@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4949:
	.size	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED2Ev, .-_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED2Ev
	.set	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED1Ev,_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED2Ev
	.align 2
	.type	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED0Ev, @function
_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED0Ev:
.LFB4951:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	leaq	16+_ZTVNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEEE(%rip), %rax
	movq	%rax, (%rdi)
	call	_ZNSt6thread6_StateD2Ev@PLT
	movl	$48, %esi
	movq	%rbx, %rdi
	call	_ZdlPvm@PLT
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4951:
	.size	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED0Ev, .-_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEED0Ev
	.align 2
	.type	_ZN12_GLOBAL__N_15SliceD2Ev, @function
_ZN12_GLOBAL__N_15SliceD2Ev:
.LFB2812:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movq	128(%rdi), %rdi
	testq	%rdi, %rdi
	je	.L55
	movq	144(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L55:
	movq	104(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L56
	movq	120(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L56:
	leaq	104(%rbx), %rbp
	addq	$32, %rbx
.L59:
	cmpq	%rbx, %rbp
	je	.L54
	subq	$24, %rbp
	movq	0(%rbp), %rdi
	testq	%rdi, %rdi
	je	.L59
	movq	16(%rbp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L59
.L54:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2812:
	.size	_ZN12_GLOBAL__N_15SliceD2Ev, .-_ZN12_GLOBAL__N_15SliceD2Ev
	.set	_ZN12_GLOBAL__N_15SliceD1Ev,_ZN12_GLOBAL__N_15SliceD2Ev
	.align 2
	.type	_ZNK12_GLOBAL__N_15Slice4dpcmEiPA16_KiRNS_5BlockE, @function
_ZNK12_GLOBAL__N_15Slice4dpcmEiPA16_KiRNS_5BlockE:
.LFB2791:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$104, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %r14
	movl	%esi, 36(%rsp)
	movq	%rdx, 24(%rsp)
	movl	156(%rdi), %eax
	leal	(%rax,%rax), %edx
	movq	%rcx, 16(%rsp)
	leaq	32(%rdi), %rax
	movq	%rax, 56(%rsp)
	movl	$0, %ebp
	leal	-1(%rdx), %eax
	cltq
	movq	%rax, 64(%rsp)
	movslq	%edx, %rax
	movq	%rax, 88(%rsp)
	movl	%esi, %eax
	movq	%rax, 40(%rsp)
	leaq	.L73(%rip), %r15
	movl	%edx, 84(%rsp)
	movq	%rbp, %r12
	jmp	.L87
.L64:
	movslq	16(%r14), %rax
	movq	64(%rsp), %rsi
	imulq	%rsi, %rax
	movslq	%ecx, %rsi
	addq	%rsi, %rax
	movq	56(%rsp), %rsi
	movq	(%rsi), %rsi
	movl	(%rsi,%rax,4), %eax
	jmp	.L65
.L63:
	movslq	%edx, %rax
	movq	(%rsp), %rsi
	movl	(%rsi,%rax,4), %eax
.L65:
	testl	%ecx, %ecx
	je	.L89
	testl	%edx, %edx
	jne	.L67
	movslq	16(%r14), %r9
	leal	-1(%rcx), %r8d
	movslq	%r8d, %r8
	movq	56(%rsp), %rsi
	movq	(%rsi), %r10
	movl	84(%rsp), %esi
	leal	(%rsi,%rdi), %edx
	movslq	%edx, %rdx
	imulq	%r9, %rdx
	addq	%r8, %rdx
	movl	(%r10,%rdx,4), %esi
	testl	%edi, %edi
	je	.L68
	movq	88(%rsp), %rdi
	imulq	%rdi, %r9
	addq	%r8, %r9
	movl	(%r10,%r9,4), %edi
	jmp	.L66
.L67:
	leal	(%rdx,%rdi,8), %esi
	movslq	%esi, %rsi
	movq	(%rsp), %r11
	movl	-4(%r11,%rsi,4), %esi
	testl	%edi, %edi
	jne	.L70
.L68:
	movl	%eax, %edi
	cmpl	$0, 156(%r14)
	je	.L66
	movslq	16(%r14), %rdx
	movq	64(%rsp), %rdi
	imulq	%rdi, %rdx
	subl	$1, %ecx
	movslq	%ecx, %rcx
	addq	%rcx, %rdx
	movq	56(%rsp), %rdi
	movq	(%rdi), %rcx
	movl	(%rcx,%rdx,4), %edi
	jmp	.L66
.L70:
	movslq	%edx, %rdx
	movq	(%rsp), %rdi
	movl	-4(%rdi,%rdx,4), %edi
	jmp	.L66
.L89:
	movl	%eax, %edi
	movl	%eax, %esi
.L66:
	cmpl	$6, 36(%rsp)
	ja	.L71
	movq	40(%rsp), %rcx
	movslq	(%r15,%rcx,4), %rdx
	addq	%r15, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L73:
	.long	.L71-.L73
	.long	.L78-.L73
	.long	.L77-.L73
	.long	.L76-.L73
	.long	.L75-.L73
	.long	.L74-.L73
	.long	.L72-.L73
	.text
.L78:
	movl	%esi, %eax
.L77:
	movq	(%r14), %rdx
	movl	8(%rdx,%r13,4), %r12d
	movl	4(%rdx,%rbp,4), %edx
	cmpl	%edx, %eax
	cmovle	%eax, %edx
	cmpl	%r12d, %eax
	cmovge	%edx, %r12d
	cmpq	$0, 24(%rsp)
	je	.L80
	movq	48(%rsp), %rax
	movl	(%rax,%rbx,4), %eax
	movl	%eax, 32(%rsp)
	movl	%eax, %edx
	subl	%r12d, %edx
	movl	%edx, %eax
	negl	%eax
	cmovs	%edx, %eax
	movl	80(%rsp), %esi
	addl	%esi, %eax
	movzbl	12(%rsp), %ecx
	sarl	%cl, %eax
	movl	%eax, %ecx
	negl	%ecx
	testl	%edx, %edx
	cmovs	%ecx, %eax
	testl	%eax, %eax
	js	.L82
	leal	(%rax,%rax), %edx
.L83:
	movq	16(%rsp), %rsi
	movl	%edx, 16(%rsi,%rbx,4)
.L84:
	movzbl	12(%rsp), %ecx
	sall	%cl, %eax
	addl	%r12d, %eax
	movq	(%r14), %rcx
	movl	8(%rcx,%r13,4), %edx
	movl	4(%rcx,%rbp,4), %ecx
	cmpl	%ecx, %eax
	cmovle	%eax, %ecx
	cmpl	%edx, %eax
	cmovge	%ecx, %edx
	movq	(%rsp), %rax
	movl	%edx, (%rax,%rbx,4)
	addq	$1, %rbx
	cmpq	$16, %rbx
	je	.L95
.L86:
	movl	%ebx, %edx
	andl	$7, %edx
	movl	%edx, %ecx
	addl	160(%r14), %ecx
	movl	%ebx, %edi
	sarl	$3, %edi
	jne	.L63
	cmpl	$0, 156(%r14)
	jne	.L64
	movq	(%r14), %rax
	movq	72(%rsp), %rsi
	movl	(%rax,%rsi,4), %eax
	jmp	.L65
.L76:
	movl	%edi, %eax
	jmp	.L77
.L75:
	addl	%eax, %esi
	movl	%esi, %eax
	subl	%edi, %eax
	jmp	.L77
.L74:
	subl	%edi, %eax
	sarl	%eax
	addl	%esi, %eax
	jmp	.L77
.L72:
	subl	%edi, %esi
	sarl	%esi
	addl	%esi, %eax
	jmp	.L77
.L71:
	addl	%eax, %esi
	movl	%esi, %eax
	sarl	%eax
	jmp	.L77
.L82:
	movl	%eax, %edx
	negl	%edx
	leal	-1(%rdx,%rdx), %edx
	jmp	.L83
.L80:
	movq	16(%rsp), %rax
	movl	16(%rax,%rbx,4), %edi
	call	_ZN12_GLOBAL__N_115to_signed_levelEi
	jmp	.L84
.L95:
	movq	96(%rsp), %r12
	addq	$1, %r12
	addq	$64, 16(%rsp)
	addq	$24, 56(%rsp)
	cmpq	$3, %r12
	je	.L96
.L87:
	movl	%r12d, %r13d
	movl	168(%r14,%r12,4), %eax
	movl	%eax, 12(%rsp)
	movl	$0, 80(%rsp)
	testl	%eax, %eax
	jle	.L62
	leal	-1(%rax), %ecx
	movl	$1, %eax
	sall	%cl, %eax
	movl	%eax, 80(%rsp)
.L62:
	movq	16(%rsp), %rax
	addq	$208, %rax
	movq	%rax, (%rsp)
	movq	%r12, %rax
	salq	$6, %rax
	movq	24(%rsp), %rbx
	addq	%rbx, %rax
	movq	%rax, 48(%rsp)
	movl	$0, %ebx
	movslq	%r13d, %r13
	leaq	12(%r13), %rax
	movq	%rax, 72(%rsp)
	leaq	8(%r13), %rbp
	addq	$4, %r13
	movq	%r12, 96(%rsp)
	jmp	.L86
.L96:
	addq	$104, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2791:
	.size	_ZNK12_GLOBAL__N_15Slice4dpcmEiPA16_KiRNS_5BlockE, .-_ZNK12_GLOBAL__N_15Slice4dpcmEiPA16_KiRNS_5BlockE
	.align 2
	.type	_ZNK12_GLOBAL__N_15Slice14dpcm_predictorEv, @function
_ZNK12_GLOBAL__N_15Slice14dpcm_predictorEv:
.LFB2790:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	movl	156(%rdi), %eax
	movl	$1, %r12d
	testl	%eax, %eax
	je	.L97
	leal	-2(%rax,%rax), %eax
	movl	160(%rdi), %esi
	movslq	16(%rdi), %r14
	movslq	%eax, %rdx
	movq	%rdx, %rbx
	imulq	%r14, %rbx
	movq	%rbx, -40(%rsp)
	movq	32(%rdi), %r15
	addl	$1, %eax
	cltq
	imulq	%r14, %rax
	movq	%rax, -32(%rsp)
	movq	(%rdi), %rax
	movl	36(%rax), %r11d
	movl	24(%rax), %r10d
	movslq	%esi, %rax
	addq	%rbx, %rax
	leaq	(%r15,%rax,4), %rdi
	movl	$1, %ebp
	movabsq	$9223372036854775807, %rax
	leal	8(%rsi), %ebx
	movl	%ebx, -44(%rsp)
	leaq	.L103(%rip), %r9
	movl	%esi, -8(%rsp)
	movq	%rax, -24(%rsp)
	movq	%rdi, -16(%rsp)
	movl	%r12d, -4(%rsp)
	jmp	.L99
.L113:
	movl	%eax, %edi
	movl	%eax, %r12d
.L100:
	cmpl	$6, %ebp
	ja	.L101
	movslq	(%r9,%r13,4), %rsi
	addq	%r9, %rsi
	jmp	*%rsi
	.section	.rodata
	.align 4
	.align 4
.L103:
	.long	.L101-.L103
	.long	.L108-.L103
	.long	.L107-.L103
	.long	.L106-.L103
	.long	.L105-.L103
	.long	.L104-.L103
	.long	.L102-.L103
	.text
.L108:
	movl	%edi, %eax
.L107:
	cmpl	%r11d, %eax
	movl	%r11d, %esi
	cmovle	%eax, %esi
	cmpl	%r10d, %eax
	cmovl	%r10d, %esi
	subl	(%rbx,%r14,4), %esi
	movl	%esi, %eax
	negl	%eax
	cmovs	%esi, %eax
	cltq
	addq	%rax, %r8
	addq	$4, %rcx
	addl	$1, %edx
	movl	-44(%rsp), %eax
	cmpl	%eax, %edx
	je	.L119
.L110:
	movq	%rcx, %rbx
	movl	(%rcx), %eax
	testl	%edx, %edx
	je	.L113
	leal	-1(%rdx), %esi
	movslq	%esi, %rsi
	movq	-32(%rsp), %rdi
	addq	%rsi, %rdi
	movl	(%r15,%rdi,4), %edi
	movq	-40(%rsp), %r12
	addq	%r12, %rsi
	movl	(%r15,%rsi,4), %r12d
	jmp	.L100
.L106:
	movl	%r12d, %eax
	jmp	.L107
.L105:
	addl	%edi, %eax
	subl	%r12d, %eax
	jmp	.L107
.L104:
	subl	%r12d, %eax
	sarl	%eax
	addl	%edi, %eax
	jmp	.L107
.L102:
	subl	%r12d, %edi
	sarl	%edi
	addl	%edi, %eax
	jmp	.L107
.L101:
	addl	%eax, %edi
	movl	%edi, %eax
	sarl	%eax
	jmp	.L107
.L119:
	movq	-24(%rsp), %rax
	cmpq	%rax, %r8
	jge	.L111
	movl	%ebp, -4(%rsp)
	movq	%r8, -24(%rsp)
.L111:
	addl	$1, %ebp
	cmpl	$8, %ebp
	je	.L117
.L99:
	movl	-8(%rsp), %edx
	movq	-16(%rsp), %rcx
	movl	$0, %r8d
	movl	%ebp, %r13d
	jmp	.L110
.L117:
	movl	-4(%rsp), %r12d
.L97:
	movl	%r12d, %eax
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2790:
	.size	_ZNK12_GLOBAL__N_15Slice14dpcm_predictorEv, .-_ZNK12_GLOBAL__N_15Slice14dpcm_predictorEv
	.globl	_Z7sch_sprRK9SchConfig
	.type	_Z7sch_sprRK9SchConfig, @function
_Z7sch_sprRK9SchConfig:
.LFB2845:
	.cfi_startproc
	movl	8(%rdi), %ecx
	movl	$0, %eax
	testl	%ecx, %ecx
	jle	.L120
	movl	%ecx, %eax
	addl	(%rdi), %eax
	subl	$1, %eax
	cltd
	idivl	%ecx
.L120:
	ret
	.cfi_endproc
.LFE2845:
	.size	_Z7sch_sprRK9SchConfig, .-_Z7sch_sprRK9SchConfig
	.globl	_Z6sch_srRK9SchConfig
	.type	_Z6sch_srRK9SchConfig, @function
_Z6sch_srRK9SchConfig:
.LFB2846:
	.cfi_startproc
	movl	12(%rdi), %ecx
	movl	$0, %eax
	testl	%ecx, %ecx
	jle	.L123
	movl	4(%rdi), %eax
	cltd
	idivl	%ecx
.L123:
	ret
	.cfi_endproc
.LFE2846:
	.size	_Z6sch_srRK9SchConfig, .-_Z6sch_srRK9SchConfig
	.globl	_Z10sch_last_wRK9SchConfig
	.type	_Z10sch_last_wRK9SchConfig, @function
_Z10sch_last_wRK9SchConfig:
.LFB2847:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	(%rdi), %ebp
	call	_Z7sch_sprRK9SchConfig@PLT
	subl	$1, %eax
	imull	8(%rbx), %eax
	subl	%eax, %ebp
	movl	%ebp, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2847:
	.size	_Z10sch_last_wRK9SchConfig, .-_Z10sch_last_wRK9SchConfig
	.globl	_Z15sch_slice_widthRK9SchConfigi
	.type	_Z15sch_slice_widthRK9SchConfigi, @function
_Z15sch_slice_widthRK9SchConfigi:
.LFB2848:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	call	_Z7sch_sprRK9SchConfig@PLT
	subl	$1, %eax
	cmpl	%ebp, %eax
	je	.L132
	movl	8(%rbx), %eax
.L128:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L132:
	.cfi_restore_state
	movq	%rbx, %rdi
	call	_Z10sch_last_wRK9SchConfig@PLT
	jmp	.L128
	.cfi_endproc
.LFE2848:
	.size	_Z15sch_slice_widthRK9SchConfigi, .-_Z15sch_slice_widthRK9SchConfigi
	.globl	_Z6sch_nbRK9SchConfigi
	.type	_Z6sch_nbRK9SchConfigi, @function
_Z6sch_nbRK9SchConfigi:
.LFB2849:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	call	_Z15sch_slice_widthRK9SchConfigi@PLT
	movl	%eax, %ecx
	movl	12(%rbx), %edx
	movl	%edx, %eax
	shrl	$31, %eax
	addl	%edx, %eax
	sarl	%eax
	leal	7(%rcx), %edx
	testl	%ecx, %ecx
	cmovns	%ecx, %edx
	sarl	$3, %edx
	imull	%edx, %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2849:
	.size	_Z6sch_nbRK9SchConfigi, .-_Z6sch_nbRK9SchConfigi
	.globl	_Z10sch_budgetRK9SchConfig
	.type	_Z10sch_budgetRK9SchConfig, @function
_Z10sch_budgetRK9SchConfig:
.LFB2850:
	.cfi_startproc
	subq	$152, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %rsi
	movq	%rsp, %rdi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	108(%rsp), %eax
	addq	$152, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2850:
	.size	_Z10sch_budgetRK9SchConfig, .-_Z10sch_budgetRK9SchConfig
	.globl	_Z15sch_slice_bytesRK9SchConfig
	.type	_Z15sch_slice_bytesRK9SchConfig, @function
_Z15sch_slice_bytesRK9SchConfig:
.LFB2851:
	.cfi_startproc
	subq	$152, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %rsi
	movq	%rsp, %rdi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	116(%rsp), %eax
	addq	$152, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2851:
	.size	_Z15sch_slice_bytesRK9SchConfig, .-_Z15sch_slice_bytesRK9SchConfig
	.globl	_Z6sch_nsRK9SchConfig
	.type	_Z6sch_nsRK9SchConfig, @function
_Z6sch_nsRK9SchConfig:
.LFB2852:
	.cfi_startproc
	subq	$152, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %rsi
	movq	%rsp, %rdi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	112(%rsp), %eax
	addq	$152, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2852:
	.size	_Z6sch_nsRK9SchConfig, .-_Z6sch_nsRK9SchConfig
	.globl	_Z10sch_qp_maxRK9SchConfig
	.type	_Z10sch_qp_maxRK9SchConfig, @function
_Z10sch_qp_maxRK9SchConfig:
.LFB2853:
	.cfi_startproc
	movl	16(%rdi), %eax
	leal	-1(%rax,%rax), %eax
	ret
	.cfi_endproc
.LFE2853:
	.size	_Z10sch_qp_maxRK9SchConfig, .-_Z10sch_qp_maxRK9SchConfig
	.globl	_Z7sch_s_cRK9SchConfig
	.type	_Z7sch_s_cRK9SchConfig, @function
_Z7sch_s_cRK9SchConfig:
.LFB2854:
	.cfi_startproc
	movl	16(%rdi), %eax
	leal	48(,%rax,4), %eax
	ret
	.cfi_endproc
.LFE2854:
	.size	_Z7sch_s_cRK9SchConfig, .-_Z7sch_s_cRK9SchConfig
	.globl	_Z9sch_shiftii
	.type	_Z9sch_shiftii, @function
_Z9sch_shiftii:
.LFB2855:
	.cfi_startproc
	testl	%edi, %edi
	jne	.L144
	movl	%esi, %eax
	shrl	$31, %eax
	addl	%esi, %eax
	sarl	%eax
	ret
.L144:
	addl	$1, %esi
	movl	%esi, %eax
	shrl	$31, %eax
	addl	%esi, %eax
	sarl	%eax
	ret
	.cfi_endproc
.LFE2855:
	.size	_Z9sch_shiftii, .-_Z9sch_shiftii
	.globl	_Z6sch_rfRK9SchConfig
	.type	_Z6sch_rfRK9SchConfig, @function
_Z6sch_rfRK9SchConfig:
.LFB2856:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$144, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %rbx
	movl	20(%rdi), %esi
	movl	16(%rdi), %edi
	call	_ZN12_GLOBAL__N_110rate_validEii
	movl	%eax, %edx
	movl	$0, %eax
	testb	%dl, %dl
	je	.L146
	movq	%rsp, %rdi
	movq	%rbx, %rsi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	100(%rsp), %eax
.L146:
	addq	$144, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2856:
	.size	_Z6sch_rfRK9SchConfig, .-_Z6sch_rfRK9SchConfig
	.globl	_Z8sch_tailRK9SchConfig
	.type	_Z8sch_tailRK9SchConfig, @function
_Z8sch_tailRK9SchConfig:
.LFB2857:
	.cfi_startproc
	subq	$152, %rsp
	.cfi_def_cfa_offset 160
	movq	%rdi, %rsi
	movq	%rsp, %rdi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	104(%rsp), %eax
	addq	$152, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2857:
	.size	_Z8sch_tailRK9SchConfig, .-_Z8sch_tailRK9SchConfig
	.globl	_Z12sch_cost_capRK9SchConfigi
	.type	_Z12sch_cost_capRK9SchConfigi, @function
_Z12sch_cost_capRK9SchConfigi:
.LFB2858:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$144, %rsp
	.cfi_def_cfa_offset 160
	movl	%esi, %ebx
	movq	%rsp, %rax
	movq	%rdi, %rsi
	movq	%rax, %rdi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	(%rsp), %eax
	subl	$1, %eax
	cmpl	%eax, %ebx
	jge	.L153
	movl	124(%rsp), %eax
.L152:
	addq	$144, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L153:
	.cfi_restore_state
	movl	128(%rsp), %eax
	jmp	.L152
	.cfi_endproc
.LFE2858:
	.size	_Z12sch_cost_capRK9SchConfigi, .-_Z12sch_cost_capRK9SchConfigi
	.globl	_Z15sch_min_slice_hiii
	.type	_Z15sch_min_slice_hiii, @function
_Z15sch_min_slice_hiii:
.LFB2859:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$336, %rsp
	.cfi_def_cfa_offset 368
	movl	%edi, %ebp
	movl	%esi, %r12d
	movl	%edx, %ebx
	movl	%edx, %esi
	movl	%r12d, %edi
	call	_ZN12_GLOBAL__N_110rate_validEii
	cmpl	$7, %ebp
	jle	.L159
	cmpb	$1, %al
	jne	.L159
	movl	$480, 152(%rsp)
	movl	$108, 156(%rsp)
	movl	%r12d, 160(%rsp)
	movl	%ebx, 164(%rsp)
	movq	%rsp, %rdi
	leaq	144(%rsp), %rsi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	sall	$4, %ebx
	movl	%ebx, %ecx
	subl	100(%rsp), %ecx
	leal	7(%rbp), %esi
	testl	%ebp, %ebp
	cmovns	%ebp, %esi
	sarl	$3, %esi
	movl	104(%rsp), %edi
	movl	$2, %edx
.L158:
	movl	%edx, %eax
	shrl	$31, %eax
	addl	%edx, %eax
	sarl	%eax
	imull	%esi, %eax
	imull	%ecx, %eax
	cmpl	%edi, %eax
	jge	.L156
	addl	$2, %edx
	cmpl	$4098, %edx
	jne	.L158
	movl	$0, %edx
	jmp	.L156
.L159:
	movl	$0, %edx
.L156:
	movl	%edx, %eax
	addq	$336, %rsp
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2859:
	.size	_Z15sch_min_slice_hiii, .-_Z15sch_min_slice_hiii
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC0:
	.string	"FRAME_W is not a multiple of 8 from 64 to 1920"
	.align 8
.LC1:
	.string	"SLICE_W is not a multiple of 8 from 64 to 1920"
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC2:
	.string	"SLICE_W is wider than FRAME_W"
	.section	.rodata.str1.8
	.align 8
.LC3:
	.string	"depth and rate are not a valid combination"
	.align 8
.LC4:
	.string	"10-bit samples are not present in the build"
	.align 8
.LC5:
	.string	"SLICE_H is odd or below the smallest height"
	.align 8
.LC6:
	.string	"FRAME_H is odd, out of range or not a multiple of SLICE_H"
	.section	.rodata.str1.1
.LC7:
	.string	"QP_INIT is above QP_MAX"
	.section	.rodata.str1.8
	.align 8
.LC8:
	.string	"the window does not lie inside the frame's slices"
	.text
	.globl	_Z16sch_config_legalRK9SchConfigPNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE
	.type	_Z16sch_config_legalRK9SchConfigPNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE, @function
_Z16sch_config_legalRK9SchConfigPNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE:
.LFB2863:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, %rbp
	movl	(%rdi), %eax
	leal	-64(%rax), %edx
	cmpl	$1856, %edx
	seta	%bl
	testb	$7, %al
	setne	%dl
	orb	%dl, %bl
	je	.L163
	movl	$0, %ebx
	testq	%rsi, %rsi
	je	.L162
	movq	8(%rsi), %rdx
	movl	$46, %r8d
	leaq	.LC0(%rip), %rcx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_replaceEmmPKcm@PLT
.L162:
	movl	%ebx, %eax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L163:
	.cfi_restore_state
	movq	%rdi, %r12
	movl	8(%rdi), %r14d
	testb	$7, %r14b
	setne	%r13b
	leal	-64(%r14), %edx
	cmpl	$1856, %edx
	seta	%dl
	orb	%dl, %r13b
	je	.L165
	testq	%rsi, %rsi
	je	.L162
	movq	8(%rsi), %rdx
	movl	$46, %r8d
	leaq	.LC1(%rip), %rcx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_replaceEmmPKcm@PLT
	jmp	.L162
.L165:
	cmpl	%r14d, %eax
	jge	.L166
	movl	%r13d, %ebx
	testq	%rsi, %rsi
	je	.L162
	movq	8(%rsi), %rdx
	movl	$29, %r8d
	leaq	.LC2(%rip), %rcx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_replaceEmmPKcm@PLT
	jmp	.L162
.L166:
	movl	20(%rdi), %eax
	movl	%eax, 8(%rsp)
	movl	16(%rdi), %r15d
	movl	%eax, %esi
	movl	%r15d, %edi
	call	_ZN12_GLOBAL__N_110rate_validEii
	movl	%eax, %ebx
	testb	%al, %al
	jne	.L167
	testq	%rbp, %rbp
	je	.L162
	movq	8(%rbp), %rdx
	movl	$42, %r8d
	leaq	.LC3(%rip), %rcx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_replaceEmmPKcm@PLT
	jmp	.L162
.L167:
	cmpl	$10, %r15d
	je	.L187
.L168:
	movl	12(%r12), %eax
	movl	%eax, 12(%rsp)
	testb	$1, %al
	je	.L188
.L169:
	movl	%r13d, %ebx
	testq	%rbp, %rbp
	je	.L162
	movq	8(%rbp), %rdx
	movl	$43, %r8d
	leaq	.LC5(%rip), %rcx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE10_M_replaceEmmPKcm@PLT
	jmp	.L162
.L187:
	movzbl	185(%r12), %eax
	testb	%al, %al
	jne	.L168
	movl	%eax, %ebx
	testq	%rbp, %rbp
	je	.L162
	leaq	.LC4(%rip), %rsi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE6assignEPKc@PLT
	jmp	.L162
.L188:
	movl	8(%rsp), %edx
	movl	%r15d, %esi
	movl	%r14d, %edi
	call	_Z15sch_min_slice_hiii@PLT
	cmpl	%eax, 12(%rsp)
	jl	.L169
	movl	4(%r12), %eax
	leal	-2(%rax), %edx
	cmpl	$2158, %edx
	seta	%r14b
	movl	%eax, %edx
	andl	$1, %edx
	orb	%dl, %r14b
	je	.L189
.L172:
	movl	%r13d, %ebx
	testq	%rbp, %rbp
	je	.L162
	leaq	.LC6(%rip), %rsi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE6assignEPKc@PLT
	jmp	.L162
.L189:
	cltd
	idivl	12(%r12)
	testl	%edx, %edx
	jne	.L172
	movl	24(%r12), %edx
	testl	%edx, %edx
	js	.L175
	movl	16(%r12), %eax
	addl	%eax, %eax
	cmpl	%eax, %edx
	jl	.L176
.L175:
	movl	%r14d, %ebx
	testq	%rbp, %rbp
	je	.L162
	leaq	.LC7(%rip), %rsi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE6assignEPKc@PLT
	jmp	.L162
.L176:
	cmpb	$0, 160(%r12)
	je	.L177
	movl	164(%r12), %edx
	testl	%edx, %edx
	js	.L178
	movl	172(%r12), %eax
	testl	%eax, %eax
	js	.L178
	movl	168(%r12), %r13d
	cmpl	%r13d, %edx
	jg	.L178
	cmpl	176(%r12), %eax
	jle	.L190
.L178:
	movl	%r14d, %ebx
	testq	%rbp, %rbp
	je	.L162
	leaq	.LC8(%rip), %rsi
	movq	%rbp, %rdi
	call	_ZNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEE6assignEPKc@PLT
	jmp	.L162
.L190:
	movq	%r12, %rdi
	call	_Z7sch_sprRK9SchConfig@PLT
	cmpl	%eax, %r13d
	jge	.L178
	movl	176(%r12), %r13d
	movq	%r12, %rdi
	call	_Z6sch_srRK9SchConfig@PLT
	cmpl	%eax, %r13d
	jge	.L178
.L177:
	testq	%rbp, %rbp
	je	.L162
	movq	$0, 8(%rbp)
	movq	0(%rbp), %rax
	movb	$0, (%rax)
	jmp	.L162
	.cfi_endproc
.LFE2863:
	.size	_Z16sch_config_legalRK9SchConfigPNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE, .-_Z16sch_config_legalRK9SchConfigPNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE
	.globl	_Z12rgb_to_ycocgjiRiS_S_
	.type	_Z12rgb_to_ycocgjiRiS_S_, @function
_Z12rgb_to_ycocgjiRiS_S_:
.LFB2865:
	.cfi_startproc
	movl	%edi, %eax
	movl	%esi, %edi
	movq	%rdx, %rsi
	movq	%rcx, %r9
	cmpl	$10, %edi
	movl	$255, %ecx
	movl	$1023, %edx
	cmove	%edx, %ecx
	movl	%eax, %edi
	shrl	$20, %edi
	andl	%ecx, %edi
	movl	%ecx, %edx
	andl	%eax, %edx
	subl	%edi, %edx
	movl	%edx, (%r9)
	sarl	%edx
	addl	%edi, %edx
	shrl	$10, %eax
	andl	%ecx, %eax
	subl	%edx, %eax
	movl	%eax, (%r8)
	sarl	%eax
	addl	%edx, %eax
	movl	%eax, (%rsi)
	ret
	.cfi_endproc
.LFE2865:
	.size	_Z12rgb_to_ycocgjiRiS_S_, .-_Z12rgb_to_ycocgjiRiS_S_
	.globl	_Z12ycocg_to_rgbiiii
	.type	_Z12ycocg_to_rgbiiii, @function
_Z12ycocg_to_rgbiiii:
.LFB2866:
	.cfi_startproc
	movl	$1, %eax
	sall	%cl, %eax
	subl	$1, %eax
	movl	%edx, %ecx
	sarl	%ecx
	subl	%ecx, %edi
	addl	%edi, %edx
	movl	%esi, %ecx
	sarl	%ecx
	subl	%ecx, %edi
	addl	%edi, %esi
	cmpl	%esi, %eax
	movl	%esi, %ecx
	cmovle	%eax, %ecx
	testl	%esi, %esi
	movl	$0, %esi
	cmovns	%ecx, %esi
	cmpl	%edx, %eax
	movl	%edx, %ecx
	cmovle	%eax, %ecx
	testl	%edx, %edx
	movl	$0, %edx
	cmovns	%ecx, %edx
	sall	$10, %edx
	orl	%esi, %edx
	cmpl	%edi, %eax
	cmovg	%edi, %eax
	testl	%edi, %edi
	movl	$0, %ecx
	cmovs	%ecx, %eax
	sall	$20, %eax
	orl	%edx, %eax
	ret
	.cfi_endproc
.LFE2866:
	.size	_Z12ycocg_to_rgbiiii, .-_Z12ycocg_to_rgbiiii
	.globl	_Z14sch_pack_ycocgiii
	.type	_Z14sch_pack_ycocgiii, @function
_Z14sch_pack_ycocgiii:
.LFB2867:
	.cfi_startproc
	sall	$10, %esi
	andl	$2096128, %esi
	andl	$1023, %edi
	orl	%edi, %esi
	sall	$21, %edx
	movl	%esi, %eax
	orl	%edx, %eax
	ret
	.cfi_endproc
.LFE2867:
	.size	_Z14sch_pack_ycocgiii, .-_Z14sch_pack_ycocgiii
	.type	_ZN12_GLOBAL__N_19fill_infoERKNS_6FormatERKNS_5SliceERKNS_5BlockEiR9BlockInfo, @function
_ZN12_GLOBAL__N_19fill_infoERKNS_6FormatERKNS_5SliceERKNS_5BlockEiR9BlockInfo:
.LFB2803:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdx, %rbp
	movq	%r8, %r12
	movl	%ecx, (%r8)
	movl	152(%rsi), %eax
	movl	%eax, 4(%r8)
	movl	(%rdx), %eax
	movl	%eax, 8(%r8)
	movl	$0, %edx
	cmpl	$4, %eax
	je	.L213
.L203:
	movl	%edx, 12(%r12)
	movl	8(%rbp), %eax
	movl	%eax, 16(%r12)
	movl	164(%rsi), %eax
	movl	%eax, 20(%r12)
	movl	0(%rbp), %edx
	cmpl	$3, %edx
	je	.L204
	cmpl	$4, %edx
	movl	$-1, %edx
	cmove	%edx, %eax
.L205:
	movl	%eax, 24(%r12)
	movl	452(%rbp), %eax
	movl	%eax, 28(%r12)
	movl	400(%rbp), %eax
	movl	%eax, 32(%r12)
	leaq	404(%rbp), %rax
	leaq	36(%r12), %rdx
	leaq	452(%rbp), %rsi
.L206:
	movl	(%rax), %ecx
	movl	%ecx, (%rdx)
	movl	4(%rax), %ecx
	movl	%ecx, 4(%rdx)
	movl	8(%rax), %ecx
	movl	%ecx, 8(%rdx)
	movl	12(%rax), %ecx
	movl	%ecx, 12(%rdx)
	addq	$16, %rax
	addq	$16, %rdx
	cmpq	%rsi, %rax
	jne	.L206
	movl	$0, %ebx
.L207:
	movl	336(%rbp,%rbx), %edx
	movl	272(%rbp,%rbx), %esi
	movl	208(%rbp,%rbx), %edi
	call	_Z14sch_pack_ycocgiii@PLT
	movl	%eax, 84(%r12,%rbx)
	addq	$4, %rbx
	cmpq	$64, %rbx
	jne	.L207
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L213:
	.cfi_restore_state
	movl	4(%rbp), %edx
	jmp	.L203
.L204:
	movl	8(%rdi), %eax
	jmp	.L205
	.cfi_endproc
.LFE2803:
	.size	_ZN12_GLOBAL__N_19fill_infoERKNS_6FormatERKNS_5SliceERKNS_5BlockEiR9BlockInfo, .-_ZN12_GLOBAL__N_19fill_infoERKNS_6FormatERKNS_5SliceERKNS_5BlockEiR9BlockInfo
	.type	_ZN12_GLOBAL__N_112trace_levelsERKNS_5BlockEPA16_iPj, @function
_ZN12_GLOBAL__N_112trace_levelsERKNS_5BlockEPA16_iPj:
.LFB2806:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbp
	movq	%rdx, %r12
	movq	%rdi, %rcx
	movq	%rsi, %r9
	leaq	192(%rdi), %r10
	movq	%rsi, %r8
.L215:
	movq	%r8, %rdi
	movl	$0, %eax
.L216:
	movl	16(%rcx,%rax), %edx
	movl	%edx, (%rdi,%rax)
	addq	$4, %rax
	cmpq	$64, %rax
	jne	.L216
	addq	$64, %rcx
	addq	$64, %r8
	cmpq	%r10, %rcx
	jne	.L215
	cmpl	$4, 0(%rbp)
	je	.L229
.L218:
	movl	$0, %ebx
.L222:
	movl	336(%rbp,%rbx), %edx
	movl	272(%rbp,%rbx), %esi
	movl	208(%rbp,%rbx), %edi
	call	_Z14sch_pack_ycocgiii@PLT
	movl	%eax, (%r12,%rbx)
	addq	$4, %rbx
	cmpq	$64, %rbx
	jne	.L222
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L229:
	.cfi_restore_state
	addq	$192, %rsi
	movl	$15, %r8d
.L221:
	cmpl	$1, 4(%rbp)
	sbbl	%edx, %edx
	addl	$2, %edx
	movslq	%edx, %rdi
	leaq	(%r9,%rdi,4), %rax
	movl	%r8d, %ecx
	subl	%edx, %ecx
	leaq	(%rcx,%rdi), %rdx
	leaq	4(%r9,%rdx,4), %rdx
.L220:
	movl	$0, (%rax)
	addq	$4, %rax
	cmpq	%rdx, %rax
	jne	.L220
	addq	$64, %r9
	cmpq	%rsi, %r9
	jne	.L221
	jmp	.L218
	.cfi_endproc
.LFE2806:
	.size	_ZN12_GLOBAL__N_112trace_levelsERKNS_5BlockEPA16_iPj, .-_ZN12_GLOBAL__N_112trace_levelsERKNS_5BlockEPA16_iPj
	.globl	_Z16sch_unpack_ycocgjRiS_S_
	.type	_Z16sch_unpack_ycocgjRiS_S_, @function
_Z16sch_unpack_ycocgjRiS_S_:
.LFB2868:
	.cfi_startproc
	movl	%edi, %eax
	andl	$1023, %eax
	movl	%eax, (%rsi)
	movl	%edi, %eax
	shrl	$10, %eax
	andl	$2047, %eax
	movl	%eax, (%rdx)
	shrl	$21, %edi
	movl	%edi, (%rcx)
	movl	(%rdx), %eax
	testb	$4, %ah
	je	.L231
	subl	$2048, %eax
	movl	%eax, (%rdx)
.L231:
	movl	(%rcx), %eax
	testb	$4, %ah
	je	.L230
	subl	$2048, %eax
	movl	%eax, (%rcx)
.L230:
	ret
	.cfi_endproc
.LFE2868:
	.size	_Z16sch_unpack_ycocgjRiS_S_, .-_Z16sch_unpack_ycocgjRiS_S_
	.section	.text._ZNSt12_Vector_baseIiSaIiEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseIiSaIiEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseIiSaIiEED2Ev
	.type	_ZNSt12_Vector_baseIiSaIiEED2Ev, @function
_ZNSt12_Vector_baseIiSaIiEED2Ev:
.LFB3241:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L236
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L236:
	ret
	.cfi_endproc
.LFE3241:
	.size	_ZNSt12_Vector_baseIiSaIiEED2Ev, .-_ZNSt12_Vector_baseIiSaIiEED2Ev
	.weak	_ZNSt12_Vector_baseIiSaIiEED1Ev
	.set	_ZNSt12_Vector_baseIiSaIiEED1Ev,_ZNSt12_Vector_baseIiSaIiEED2Ev
	.section	.rodata._ZNSt6vectorIiSaIiEE7reserveEm.str1.1,"aMS",@progbits,1
.LC9:
	.string	"vector::reserve"
	.section	.text._ZNSt6vectorIiSaIiEE7reserveEm,"axG",@progbits,_ZNSt6vectorIiSaIiEE7reserveEm,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE7reserveEm
	.type	_ZNSt6vectorIiSaIiEE7reserveEm, @function
_ZNSt6vectorIiSaIiEE7reserveEm:
.LFB3247:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rsi, %rax
	shrq	$61, %rax
	jne	.L248
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	movq	(%rdi), %rdx
	movq	16(%rdi), %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	cmpq	%rsi, %rax
	jnb	.L239
	movq	8(%rdi), %r13
	subq	%rdx, %r13
	movl	$0, %r12d
	testq	%rsi, %rsi
	je	.L242
	leaq	0(,%rsi,4), %rdi
	call	_Znwm@PLT
	movq	%rax, %r12
.L242:
	movq	(%rbx), %r14
	movq	8(%rbx), %rdx
	subq	%r14, %rdx
	testq	%rdx, %rdx
	jg	.L249
	testq	%r14, %r14
	je	.L245
	movq	16(%rbx), %rsi
	subq	%r14, %rsi
	jmp	.L244
.L248:
	leaq	.LC9(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L249:
	movq	%r14, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	movq	16(%rbx), %rsi
	subq	%r14, %rsi
.L244:
	movq	%r14, %rdi
	call	_ZdlPvm@PLT
.L245:
	movq	%r12, (%rbx)
	addq	%r12, %r13
	movq	%r13, 8(%rbx)
	leaq	(%r12,%rbp,4), %rax
	movq	%rax, 16(%rbx)
.L239:
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3247:
	.size	_ZNSt6vectorIiSaIiEE7reserveEm, .-_ZNSt6vectorIiSaIiEE7reserveEm
	.section	.text._ZNSt12_Vector_baseImSaImEED2Ev,"axG",@progbits,_ZNSt12_Vector_baseImSaImEED5Ev,comdat
	.align 2
	.weak	_ZNSt12_Vector_baseImSaImEED2Ev
	.type	_ZNSt12_Vector_baseImSaImEED2Ev, @function
_ZNSt12_Vector_baseImSaImEED2Ev:
.LFB3273:
	.cfi_startproc
	movq	(%rdi), %rax
	testq	%rax, %rax
	je	.L253
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	16(%rdi), %rsi
	subq	%rax, %rsi
	movq	%rax, %rdi
	call	_ZdlPvm@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L253:
	ret
	.cfi_endproc
.LFE3273:
	.size	_ZNSt12_Vector_baseImSaImEED2Ev, .-_ZNSt12_Vector_baseImSaImEED2Ev
	.weak	_ZNSt12_Vector_baseImSaImEED1Ev
	.set	_ZNSt12_Vector_baseImSaImEED1Ev,_ZNSt12_Vector_baseImSaImEED2Ev
	.section	.text._ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev,"axG",@progbits,_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED5Ev,comdat
	.align 2
	.weak	_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev
	.type	_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev, @function
_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev:
.LFB3332:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %r12
	movq	8(%rdi), %rbp
	movq	(%rdi), %rbx
	cmpq	%rbx, %rbp
	jne	.L259
.L257:
	movq	(%r12), %rdi
	testq	%rdi, %rdi
	je	.L256
	movq	16(%r12), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L256:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L258:
	.cfi_restore_state
	addq	$24, %rbx
	cmpq	%rbx, %rbp
	je	.L257
.L259:
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L258
	movq	16(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L258
	.cfi_endproc
.LFE3332:
	.size	_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev, .-_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev
	.weak	_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED1Ev
	.set	_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED1Ev,_ZNSt6vectorIS_I9BlockInfoSaIS0_EESaIS2_EED2Ev
	.section	.rodata._ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_.str1.1,"aMS",@progbits,1
.LC10:
	.string	"vector::_M_realloc_insert"
	.section	.text._ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_,"axG",@progbits,_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_
	.type	_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_, @function
_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_:
.LFB3519:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, 8(%rsp)
	movq	8(%rdi), %rbp
	movq	(%rdi), %r13
	movq	%rbp, %rax
	subq	%r13, %rax
	sarq	$3, %rax
	movabsq	$1152921504606846975, %rdx
	cmpq	%rdx, %rax
	je	.L280
	movq	%rdi, %rbx
	cmpq	%r13, %rbp
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L266
	movabsq	$1152921504606846975, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %r15
	subq	%r13, %r15
	movl	$0, %r12d
	testq	%rax, %rax
	je	.L267
	jmp	.L274
.L280:
	leaq	.LC10(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L281:
	movq	%r15, %rdx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	leaq	8(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L269
	addq	%rbp, %r15
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
	jmp	.L273
.L266:
	movq	(%rsp), %r15
	subq	%r13, %r15
	movabsq	$1152921504606846975, %r14
.L274:
	leaq	0(,%r14,8), %rdi
	call	_Znwm@PLT
	movq	%rax, %r12
.L267:
	movq	8(%rsp), %rax
	movq	(%rax), %rax
	movq	%rax, (%r12,%r15)
	testq	%r15, %r15
	jg	.L281
	leaq	8(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L271
.L269:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r15, %rdi
	call	memcpy@PLT
.L271:
	addq	%rbp, %r15
	testq	%r13, %r13
	je	.L272
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
.L273:
	movq	%r13, %rdi
	call	_ZdlPvm@PLT
.L272:
	movq	%r12, (%rbx)
	movq	%r15, 8(%rbx)
	leaq	(%r12,%r14,8), %rax
	movq	%rax, 16(%rbx)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3519:
	.size	_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_, .-_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_
	.section	.rodata._ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi.str1.8,"aMS",@progbits,1
	.align 8
.LC11:
	.string	"cannot create std::vector larger than max_size()"
	.section	.text._ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi,"axG",@progbits,_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi
	.type	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi, @function
_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi:
.LFB3535:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movq	%rsi, %rcx
	movq	%rdx, %rbp
	movq	(%rdi), %rax
	movq	16(%rdi), %rdx
	subq	%rax, %rdx
	sarq	$2, %rdx
	cmpq	%rsi, %rdx
	jb	.L306
	movq	8(%rdi), %rdx
	movq	%rdx, %rsi
	subq	%rax, %rsi
	sarq	$2, %rsi
	cmpq	%rcx, %rsi
	jnb	.L289
	movl	0(%rbp), %esi
	cmpq	%rdx, %rax
	je	.L290
.L291:
	movl	%esi, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L291
.L290:
	movq	8(%rbx), %rax
	movq	%rax, %rsi
	subq	(%rbx), %rsi
	sarq	$2, %rsi
	movq	%rax, %rdx
	subq	%rsi, %rcx
	je	.L292
	leaq	(%rax,%rcx,4), %rdx
	movl	0(%rbp), %ecx
	cmpq	%rax, %rdx
	je	.L299
.L293:
	movl	%ecx, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L293
.L292:
	movq	%rdx, 8(%rbx)
.L282:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L306:
	.cfi_restore_state
	movq	%rsi, %rax
	shrq	$61, %rax
	jne	.L307
	testq	%rsi, %rsi
	je	.L296
	leaq	0(,%rsi,4), %r12
	movq	%r12, %rdi
	call	_Znwm@PLT
	leaq	(%rax,%r12), %rcx
	movl	0(%rbp), %esi
	cmpq	%rax, %rcx
	je	.L297
	movq	%rax, %rdx
.L286:
	movl	%esi, (%rdx)
	addq	$4, %rdx
	cmpq	%rdx, %rcx
	jne	.L286
.L285:
	movq	(%rbx), %rdi
	movq	16(%rbx), %rsi
	movq	%rax, (%rbx)
	movq	%rcx, 8(%rbx)
	movq	%rcx, 16(%rbx)
	testq	%rdi, %rdi
	je	.L282
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L282
.L307:
	leaq	.LC11(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L296:
	movl	$0, %eax
	movl	$0, %ecx
	jmp	.L285
.L297:
	movq	%rax, %rcx
	jmp	.L285
.L299:
	movq	%rax, %rdx
	jmp	.L292
.L289:
	movq	%rax, %rdx
	testq	%rcx, %rcx
	je	.L294
	leaq	(%rax,%rcx,4), %rdx
	movl	0(%rbp), %ecx
	cmpq	%rdx, %rax
	je	.L294
.L295:
	movl	%ecx, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L295
.L294:
	cmpq	%rdx, 8(%rbx)
	je	.L282
	movq	%rdx, 8(%rbx)
	jmp	.L282
	.cfi_endproc
.LFE3535:
	.size	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi, .-_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi
	.section	.text._ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_,"axG",@progbits,_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_,comdat
	.align 2
	.weak	_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_
	.type	_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_, @function
_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_:
.LFB3583:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbp
	movq	%rsi, %rax
	movq	%rdx, %rbx
	movq	(%rdi), %r8
	movq	16(%rdi), %rdx
	subq	%r8, %rdx
	sarq	$3, %rdx
	movabsq	$6611239104111443311, %rcx
	imulq	%rcx, %rdx
	cmpq	%rsi, %rdx
	jb	.L330
	movq	8(%rdi), %r9
	movq	%r9, %rdx
	subq	%r8, %rdx
	sarq	$3, %rdx
	movabsq	$6611239104111443311, %rcx
	imulq	%rcx, %rdx
	cmpq	%rsi, %rdx
	jb	.L331
	testq	%rsi, %rsi
	jne	.L332
.L320:
	cmpq	%r8, 8(%rbp)
	je	.L308
	movq	%r8, 8(%rbp)
.L308:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L330:
	.cfi_restore_state
	movabsq	$2889527580468288, %rdx
	cmpq	%rsi, %rdx
	jb	.L333
	testq	%rsi, %rsi
	je	.L322
	imulq	$3192, %rsi, %r12
	movq	%r12, %rdi
	call	_Znwm@PLT
	movq	%rax, %r8
	leaq	(%rax,%r12), %rdx
	cmpq	%rdx, %rax
	je	.L323
.L312:
	movl	$399, %ecx
	movq	%rax, %rdi
	movq	%rbx, %rsi
	rep movsq
	addq	$3192, %rax
	cmpq	%rdx, %rax
	jne	.L312
	leaq	-3192(%r12), %rax
	shrq	$3, %rax
	movabsq	$1999553085684055407, %rcx
	imulq	%rcx, %rax
	movabsq	$2305843009213693951, %rcx
	andq	%rcx, %rax
	addq	$1, %rax
	imulq	$3192, %rax, %rax
	addq	%r8, %rax
	jmp	.L311
.L333:
	leaq	.LC11(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L322:
	movl	$0, %edx
	movl	$0, %r8d
	movl	$0, %eax
.L311:
	movq	0(%rbp), %rdi
	movq	16(%rbp), %rsi
	movq	%r8, 0(%rbp)
	movq	%rax, 8(%rbp)
	movq	%rdx, 16(%rbp)
	testq	%rdi, %rdi
	je	.L308
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L308
.L323:
	movq	%rdx, %r8
	movq	%rdx, %rax
	jmp	.L311
.L331:
	cmpq	%r9, %r8
	je	.L316
.L317:
	movl	$399, %ecx
	movq	%r8, %rdi
	movq	%rbx, %rsi
	rep movsq
	addq	$3192, %r8
	cmpq	%r8, %r9
	jne	.L317
.L316:
	movq	8(%rbp), %r8
	movq	%r8, %rdx
	subq	0(%rbp), %rdx
	sarq	$3, %rdx
	movabsq	$6611239104111443311, %rcx
	imulq	%rcx, %rdx
	subq	%rdx, %rax
	jne	.L334
.L318:
	movq	%r8, 8(%rbp)
	jmp	.L308
.L334:
	imulq	$3192, %rax, %rax
	leaq	(%r8,%rax), %rdx
	cmpq	%r8, %rdx
	je	.L318
	movq	%r8, %rax
.L319:
	movl	$399, %ecx
	movq	%rax, %rdi
	movq	%rbx, %rsi
	rep movsq
	addq	$3192, %rax
	cmpq	%rax, %rdx
	jne	.L319
	subq	%r8, %rdx
	leaq	-3192(%rdx), %rax
	shrq	$3, %rax
	movabsq	$1999553085684055407, %rdx
	imulq	%rdx, %rax
	movabsq	$2305843009213693951, %rdx
	andq	%rdx, %rax
	addq	$1, %rax
	imulq	$3192, %rax, %rax
	addq	%rax, %r8
	jmp	.L318
.L332:
	imulq	$3192, %rsi, %rax
	leaq	(%r8,%rax), %r9
	cmpq	%r9, %r8
	je	.L324
	movq	%r8, %rdx
.L321:
	movl	$399, %ecx
	movq	%rdx, %rdi
	movq	%rbx, %rsi
	rep movsq
	addq	$3192, %rdx
	cmpq	%rdx, %r9
	jne	.L321
	subq	$3192, %rax
	shrq	$3, %rax
	movabsq	$1999553085684055407, %rdx
	imulq	%rdx, %rax
	movabsq	$2305843009213693951, %rdx
	andq	%rdx, %rax
	addq	$1, %rax
	imulq	$3192, %rax, %rax
	addq	%rax, %r8
	jmp	.L320
.L324:
	movq	%r9, %r8
	jmp	.L320
	.cfi_endproc
.LFE3583:
	.size	_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_, .-_ZNSt6vectorI11SchEncTraceSaIS0_EE14_M_fill_assignEmRKS0_
	.section	.text._ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_,"axG",@progbits,_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_,comdat
	.align 2
	.weak	_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_
	.type	_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_, @function
_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_:
.LFB3594:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbp
	movq	%rsi, %r12
	movq	%rdx, %rbx
	movq	(%rdi), %rax
	movq	16(%rdi), %rdx
	subq	%rax, %rdx
	sarq	$2, %rdx
	movabsq	$-2686419039860614313, %rcx
	imulq	%rcx, %rdx
	cmpq	%rsi, %rdx
	jb	.L357
	movq	8(%rdi), %r8
	movq	%r8, %rdx
	subq	%rax, %rdx
	sarq	$2, %rdx
	movabsq	$-2686419039860614313, %rcx
	imulq	%rcx, %rdx
	cmpq	%rsi, %rdx
	jb	.L358
	testq	%rsi, %rsi
	jne	.L359
.L347:
	cmpq	%rax, 8(%rbp)
	je	.L335
	movq	%rax, 8(%rbp)
.L335:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L357:
	.cfi_restore_state
	movabsq	$22386825332171785, %rax
	cmpq	%rsi, %rax
	jb	.L360
	testq	%rsi, %rsi
	je	.L349
	imulq	$412, %rsi, %r12
	movq	%r12, %rdi
	call	_Znwm@PLT
	movq	%rax, %r8
	leaq	(%rax,%r12), %rdx
	cmpq	%rdx, %rax
	je	.L350
	movq	%rax, %rcx
.L339:
	movq	(%rbx), %rax
	movq	%rax, (%rcx)
	leaq	412(%rcx), %rax
	movq	404(%rbx), %rsi
	movq	%rsi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%rbx, %rsi
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rax, %rcx
	cmpq	%rdx, %rax
	jne	.L339
	leaq	-412(%r12), %rax
	shrq	$2, %rax
	movabsq	$1925266978566773591, %rcx
	imulq	%rcx, %rax
	movabsq	$4611686018427387903, %rcx
	andq	%rcx, %rax
	addq	$1, %rax
	imulq	$412, %rax, %rax
	addq	%r8, %rax
	jmp	.L338
.L360:
	leaq	.LC11(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L349:
	movl	$0, %edx
	movl	$0, %r8d
	movl	$0, %eax
.L338:
	movq	0(%rbp), %rdi
	movq	16(%rbp), %rsi
	movq	%r8, 0(%rbp)
	movq	%rax, 8(%rbp)
	movq	%rdx, 16(%rbp)
	testq	%rdi, %rdi
	je	.L335
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L335
.L350:
	movq	%rdx, %r8
	movq	%rdx, %rax
	jmp	.L338
.L358:
	cmpq	%r8, %rax
	je	.L343
.L344:
	movq	(%rbx), %rdx
	movq	%rdx, (%rax)
	leaq	412(%rax), %rdx
	movq	404(%rbx), %rcx
	movq	%rcx, 404(%rax)
	leaq	8(%rax), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rax
	movq	%rbx, %rsi
	subq	%rax, %rsi
	addl	$412, %eax
	shrl	$3, %eax
	movl	%eax, %ecx
	rep movsq
	movq	%rdx, %rax
	cmpq	%rdx, %r8
	jne	.L344
.L343:
	movq	8(%rbp), %rdx
	movq	%rdx, %rax
	subq	0(%rbp), %rax
	sarq	$2, %rax
	movabsq	$-2686419039860614313, %rcx
	imulq	%rcx, %rax
	subq	%rax, %r12
	jne	.L361
.L345:
	movq	%rdx, 8(%rbp)
	jmp	.L335
.L361:
	imulq	$412, %r12, %r12
	leaq	(%rdx,%r12), %r8
	cmpq	%rdx, %r8
	je	.L345
	movq	%rdx, %rcx
.L346:
	movq	(%rbx), %rax
	movq	%rax, (%rcx)
	leaq	412(%rcx), %rax
	movq	404(%rbx), %rsi
	movq	%rsi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%rbx, %rsi
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rax, %rcx
	cmpq	%rax, %r8
	jne	.L346
	subq	%rdx, %r8
	leaq	-412(%r8), %rax
	shrq	$2, %rax
	movabsq	$1925266978566773591, %rcx
	imulq	%rcx, %rax
	movabsq	$4611686018427387903, %rcx
	andq	%rcx, %rax
	addq	$1, %rax
	imulq	$412, %rax, %rax
	addq	%rax, %rdx
	jmp	.L345
.L359:
	imulq	$412, %rsi, %r12
	leaq	(%rax,%r12), %r8
	cmpq	%r8, %rax
	je	.L351
	movq	%rax, %rcx
.L348:
	movq	(%rbx), %rdx
	movq	%rdx, (%rcx)
	leaq	412(%rcx), %rdx
	movq	404(%rbx), %rsi
	movq	%rsi, 404(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%rbx, %rsi
	subq	%rcx, %rsi
	addl	$412, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rdx, %rcx
	cmpq	%rdx, %r8
	jne	.L348
	leaq	-412(%r12), %rdx
	shrq	$2, %rdx
	movabsq	$1925266978566773591, %rcx
	imulq	%rcx, %rdx
	movabsq	$4611686018427387903, %rcx
	andq	%rcx, %rdx
	addq	$1, %rdx
	imulq	$412, %rdx, %rdx
	addq	%rdx, %rax
	jmp	.L347
.L351:
	movq	%r8, %rax
	jmp	.L347
	.cfi_endproc
.LFE3594:
	.size	_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_, .-_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_
	.section	.text._ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_,"axG",@progbits,_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_
	.type	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_, @function
_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_:
.LFB3596:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, %r12
	movq	8(%rdi), %rax
	movq	%rax, 8(%rsp)
	movq	(%rdi), %r15
	subq	%r15, %rax
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rdx
	imulq	%rdx, %rax
	movabsq	$62320081330099836, %rdx
	cmpq	%rdx, %rax
	je	.L379
	movq	%rdi, %r13
	cmpq	%r15, 8(%rsp)
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L365
	movabsq	$62320081330099836, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %rbp
	subq	%r15, %rbp
	movl	$0, %ebx
	testq	%rax, %rax
	je	.L366
	jmp	.L373
.L379:
	leaq	.LC10(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L380:
	movq	%rbp, %rdx
	movq	%r15, %rsi
	movq	%rbx, %rdi
	call	memmove@PLT
	leaq	148(%rbx,%rbp), %r12
	movq	8(%rsp), %rbp
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L368
	addq	%rbp, %r12
	movq	16(%r13), %rsi
	subq	%r15, %rsi
	jmp	.L372
.L365:
	movq	(%rsp), %rbp
	subq	%r15, %rbp
	movabsq	$62320081330099836, %r14
.L373:
	leaq	(%r14,%r14,8), %rax
	leaq	(%r14,%rax,4), %rdi
	salq	$2, %rdi
	call	_Znwm@PLT
	movq	%rax, %rbx
.L366:
	movdqu	(%r12), %xmm0
	movups	%xmm0, (%rbx,%rbp)
	movdqu	16(%r12), %xmm1
	movups	%xmm1, 16(%rbx,%rbp)
	movdqu	32(%r12), %xmm2
	movups	%xmm2, 32(%rbx,%rbp)
	movdqu	48(%r12), %xmm3
	movups	%xmm3, 48(%rbx,%rbp)
	movdqu	64(%r12), %xmm4
	movups	%xmm4, 64(%rbx,%rbp)
	movdqu	80(%r12), %xmm5
	movups	%xmm5, 80(%rbx,%rbp)
	movdqu	96(%r12), %xmm6
	movups	%xmm6, 96(%rbx,%rbp)
	movdqu	112(%r12), %xmm7
	movups	%xmm7, 112(%rbx,%rbp)
	movdqu	128(%r12), %xmm0
	movups	%xmm0, 128(%rbx,%rbp)
	movl	144(%r12), %eax
	movl	%eax, 144(%rbx,%rbp)
	testq	%rbp, %rbp
	jg	.L380
	leaq	148(%rbx,%rbp), %r12
	movq	8(%rsp), %rbp
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L370
.L368:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r12, %rdi
	call	memcpy@PLT
.L370:
	addq	%rbp, %r12
	testq	%r15, %r15
	je	.L371
	movq	16(%r13), %rsi
	subq	%r15, %rsi
.L372:
	movq	%r15, %rdi
	call	_ZdlPvm@PLT
.L371:
	movq	%rbx, 0(%r13)
	movq	%r12, 8(%r13)
	leaq	(%r14,%r14,8), %rax
	leaq	(%r14,%rax,4), %rax
	leaq	(%rbx,%rax,4), %rax
	movq	%rax, 16(%r13)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3596:
	.size	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_, .-_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_
	.section	.text._ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa,"axG",@progbits,_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa,comdat
	.align 2
	.weak	_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa
	.type	_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa, @function
_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa:
.LFB3601:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	movq	%rdx, %r12
	movq	(%rdi), %rdi
	movq	16(%rbx), %rax
	subq	%rdi, %rax
	cmpq	%rsi, %rax
	jb	.L392
	movq	8(%rbx), %rdx
	subq	%rdi, %rdx
	cmpq	%rsi, %rdx
	jb	.L393
	testq	%rsi, %rsi
	jne	.L394
.L389:
	cmpq	%rdi, 8(%rbx)
	je	.L381
	movq	%rdi, 8(%rbx)
.L381:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L392:
	.cfi_restore_state
	testq	%rsi, %rsi
	js	.L395
	je	.L390
	movq	%rsi, %rdi
	call	_Znwm@PLT
	movq	%rax, %r13
	leaq	(%rax,%rbp), %r14
	movzbl	(%r12), %esi
	movq	%rbp, %rdx
	movq	%rax, %rdi
	call	memset@PLT
.L384:
	movq	(%rbx), %rdi
	movq	16(%rbx), %rsi
	movq	%r13, (%rbx)
	movq	%r14, 8(%rbx)
	movq	%r14, 16(%rbx)
	testq	%rdi, %rdi
	je	.L381
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L381
.L395:
	leaq	.LC11(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L390:
	movl	$0, %r13d
	movl	$0, %r14d
	jmp	.L384
.L393:
	testq	%rdx, %rdx
	jne	.L396
.L387:
	movq	8(%rbx), %rdi
	movq	%rdi, %rax
	subq	(%rbx), %rax
	subq	%rax, %rbp
	jne	.L397
.L388:
	movq	%rdi, 8(%rbx)
	jmp	.L381
.L396:
	movzbl	(%r12), %esi
	call	memset@PLT
	jmp	.L387
.L397:
	leaq	(%rdi,%rbp), %r13
	movzbl	(%r12), %esi
	movq	%rbp, %rdx
	call	memset@PLT
	movq	%r13, %rdi
	jmp	.L388
.L394:
	leaq	(%rdi,%rsi), %r13
	movzbl	(%r12), %esi
	movq	%rbp, %rdx
	call	memset@PLT
	movq	%r13, %rdi
	jmp	.L389
	.cfi_endproc
.LFE3601:
	.size	_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa, .-_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa
	.text
	.globl	_Z14sch_slot_modelRK9SchConfigRKSt6vectorI9BlockInfoSaIS3_EEP12SchSlotTrace
	.type	_Z14sch_slot_modelRK9SchConfigRKSt6vectorI9BlockInfoSaIS3_EEP12SchSlotTrace, @function
_Z14sch_slot_modelRK9SchConfigRKSt6vectorI9BlockInfoSaIS3_EEP12SchSlotTrace:
.LFB2869:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$328, %rsp
	.cfi_def_cfa_offset 384
	movq	%rdi, %rax
	movq	%rsi, %rbx
	movq	%rdx, %rbp
	leaq	176(%rsp), %rdi
	movq	%rax, %rsi
	call	_ZN12_GLOBAL__N_111make_formatERK9SchConfig
	movl	264(%rsp), %eax
	movl	288(%rsp), %r12d
	movl	$0, 116(%rsp)
	movl	$0, 120(%rsp)
	movl	$0, 124(%rsp)
	movl	$0, 128(%rsp)
	movl	$0, 132(%rsp)
	movl	$0, 136(%rsp)
	movl	$0, 140(%rsp)
	movl	$0, 144(%rsp)
	movl	$0, 148(%rsp)
	movl	$0, 152(%rsp)
	movl	$0, 156(%rsp)
	movl	$0, 160(%rsp)
	movl	$20, 100(%rsp)
	movl	%eax, 112(%rsp)
	movl	%eax, 108(%rsp)
	movl	%eax, 104(%rsp)
	movb	$-1, 315(%rsp)
	movslq	%r12d, %r13
	leaq	315(%rsp), %rdx
	movq	%r13, %rsi
	movq	%rbp, %rdi
	call	_ZNSt6vectorIaSaIaEE14_M_fill_assignEmRKa@PLT
	movl	$-1, 316(%rsp)
	leaq	316(%rsp), %rdx
	leaq	24(%rbp), %rdi
	movq	%r13, %rsi
	call	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi@PLT
	movb	$0, 68(%rbp)
	movq	(%rbx), %rdx
	movq	8(%rbx), %rax
	cmpq	%rax, %rdx
	je	.L410
	movq	%rdx, %r15
	movl	$0, %ebx
	leaq	32(%rsp), %rdi
	movq	%rdi, 16(%rsp)
	leaq	96(%rsp), %r13
	movq	%rax, 24(%rsp)
	jmp	.L409
.L417:
	movl	%r8d, %eax
.L401:
	movl	52(%rsi), %ecx
	cmpl	%edx, %ecx
	cmovl	%edx, %ecx
	movl	%ecx, 52(%rsi)
	addl	$1, %r9d
	addq	$4, %r11
	cmpl	$4, %r9d
	je	.L403
.L400:
	movq	%r11, %rsi
	movl	20(%r11), %edx
	movl	4(%r11), %r10d
	cmpl	%r10d, %edx
	jge	.L401
	movslq	%ebx, %rcx
	movl	%eax, %r8d
.L404:
	cmpl	%ebx, %r12d
	jle	.L417
	movl	36(%rsi), %eax
	movq	0(%rbp), %r14
	movb	%r9b, (%r14,%rcx)
	movq	24(%rbp), %r14
	movl	%eax, (%r14,%rcx,4)
	addl	$1, %eax
	movl	%eax, 36(%rsi)
	addl	$1, %ebx
	addl	$48, %edx
	movl	%edx, 20(%rsi)
	addq	$1, %rcx
	cmpl	%edx, %r10d
	jg	.L404
	movl	%r8d, %eax
	jmp	.L401
.L403:
	movq	8(%rsp), %rdx
	movl	%eax, %esi
	movq	%rdi, %r9
	movl	$0, %r8d
.L406:
	movl	20(%r13,%rdx,4), %eax
	movl	(%r9,%rdx,4), %ecx
	cmpl	%ecx, %eax
	movl	$1, %r11d
	cmovl	%r11d, %r8d
	subl	%ecx, %eax
	movl	%eax, 20(%r13,%rdx,4)
	addq	$1, %rdx
	cmpl	$3, %edx
	jle	.L406
	testb	%r8b, %r8b
	je	.L407
	movb	$1, 68(%rbp)
.L407:
	addl	$1, %esi
	addq	$16, %rdi
	cmpl	$4, %esi
	je	.L418
.L408:
	testl	%esi, %esi
	setne	%r9b
	movzbl	%r9b, %r9d
	setne	%dl
	movzbl	%dl, %edx
	leaq	0(%r13,%rdx,4), %r11
	movq	%rdx, 8(%rsp)
	movl	%esi, %eax
	jmp	.L400
.L418:
	addq	$148, %r15
	cmpq	%r15, 24(%rsp)
	je	.L399
.L409:
	movq	16(%rsp), %r14
	movq	%r14, %rsi
	movq	%r15, %rdi
	call	_ZN12_GLOBAL__N_112step_lengthsERK9BlockInfoPA4_i
	movq	%r14, %rdi
	movl	$0, %esi
	jmp	.L408
.L410:
	movl	$0, %ebx
.L399:
	movl	%ebx, 48(%rbp)
	movl	148(%rsp), %eax
	movl	%eax, 52(%rbp)
	movl	152(%rsp), %eax
	movl	%eax, 56(%rbp)
	movl	156(%rsp), %eax
	movl	%eax, 60(%rbp)
	movl	160(%rsp), %eax
	movl	%eax, 64(%rbp)
	addq	$328, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2869:
	.size	_Z14sch_slot_modelRK9SchConfigRKSt6vectorI9BlockInfoSaIS3_EEP12SchSlotTrace, .-_Z14sch_slot_modelRK9SchConfigRKSt6vectorI9BlockInfoSaIS3_EEP12SchSlotTrace
	.section	.rodata._ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh.str1.1,"aMS",@progbits,1
.LC12:
	.string	"vector::_M_fill_insert"
	.section	.text._ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh,"axG",@progbits,_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh,comdat
	.align 2
	.weak	_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh
	.type	_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh, @function
_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh:
.LFB3608:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movq	%rcx, (%rsp)
	testq	%rdx, %rdx
	je	.L419
	movq	%rdi, %rbp
	movq	%rsi, %r12
	movq	%rdx, %rbx
	movq	8(%rdi), %r13
	movq	16(%rdi), %rax
	subq	%r13, %rax
	cmpq	%rdx, %rax
	jb	.L421
	movzbl	(%rcx), %r15d
	movq	%r13, %r14
	subq	%rsi, %r14
	cmpq	%r14, %rdx
	jb	.L442
	subq	%r14, %rbx
	movq	%rbx, %rdx
	jne	.L443
.L427:
	movq	%r13, 8(%rbp)
	cmpq	$1, %r14
	jle	.L428
	movq	%r14, %rdx
	movq	%r12, %rsi
	movq	%r13, %rdi
	call	memmove@PLT
.L429:
	addq	%r14, 8(%rbp)
	testq	%r14, %r14
	je	.L419
.L430:
	movzbl	%r15b, %esi
	movq	%r14, %rdx
	movq	%r12, %rdi
	call	memset@PLT
	jmp	.L419
.L442:
	movq	%r13, %r14
	subq	%rdx, %r14
	cmpq	$1, %rdx
	jle	.L423
	movq	%r14, %rsi
	movq	%r13, %rdi
	call	memmove@PLT
.L424:
	addq	%rbx, 8(%rbp)
	movq	%r14, %rdx
	subq	%r12, %rdx
	cmpq	$1, %rdx
	jle	.L425
	movq	%r13, %rdi
	subq	%rdx, %rdi
	movq	%r12, %rsi
	call	memmove@PLT
.L426:
	movzbl	%r15b, %esi
	movq	%rbx, %rdx
	movq	%r12, %rdi
	call	memset@PLT
	jmp	.L419
.L423:
	jne	.L424
	movzbl	(%r14), %eax
	movb	%al, 0(%r13)
	jmp	.L424
.L425:
	jne	.L426
	movzbl	(%r12), %eax
	movb	%al, -1(%r13)
	jmp	.L426
.L443:
	leaq	0(%r13,%rbx), %rbx
	movzbl	%r15b, %esi
	movq	%r13, %rdi
	call	memset@PLT
	movq	%rbx, %r13
	jmp	.L427
.L428:
	jne	.L429
	movzbl	(%r12), %eax
	movb	%al, 0(%r13)
	addq	$1, 8(%rbp)
	jmp	.L430
.L421:
	movq	(%rdi), %r15
	movq	%r13, %rdx
	subq	%r15, %rdx
	movabsq	$9223372036854775807, %rax
	subq	%rdx, %rax
	cmpq	%rbx, %rax
	jb	.L444
	cmpq	%rdx, %rbx
	movq	%rdx, %rax
	cmovnb	%rbx, %rax
	addq	%rdx, %rax
	jc	.L432
	movabsq	$9223372036854775807, %rdx
	cmpq	%rdx, %rax
	cmovbe	%rax, %rdx
	movq	%rdx, 16(%rsp)
	movq	%rsi, %rdi
	subq	%r15, %rdi
	movq	%rdi, 24(%rsp)
	movq	%rdi, 8(%rsp)
	movl	$0, %r14d
	testq	%rax, %rax
	je	.L433
.L439:
	movq	16(%rsp), %rdi
	call	_Znwm@PLT
	movq	%rax, %r14
.L433:
	movq	(%rsp), %rax
	movzbl	(%rax), %esi
	movq	8(%rsp), %rax
	leaq	(%r14,%rax), %rdi
	movq	%rbx, %rdx
	call	memset@PLT
	cmpq	$1, 24(%rsp)
	jle	.L434
	movq	8(%rsp), %rdx
	movq	%r15, %rsi
	movq	%r14, %rdi
	call	memmove@PLT
.L435:
	movq	8(%rsp), %rax
	addq	%rax, %rbx
	addq	%r14, %rbx
	subq	%r12, %r13
	cmpq	$1, %r13
	jle	.L436
	movq	%r13, %rdx
	movq	%r12, %rsi
	movq	%rbx, %rdi
	call	memcpy@PLT
.L437:
	addq	%r13, %rbx
	testq	%r15, %r15
	je	.L438
	movq	16(%rbp), %rsi
	subq	%r15, %rsi
	movq	%r15, %rdi
	call	_ZdlPvm@PLT
.L438:
	movq	%r14, 0(%rbp)
	movq	%rbx, 8(%rbp)
	movq	16(%rsp), %rax
	addq	%rax, %r14
	movq	%r14, 16(%rbp)
.L419:
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L444:
	.cfi_restore_state
	leaq	.LC12(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L434:
	cmpq	$1, 24(%rsp)
	jne	.L435
	movzbl	(%r15), %eax
	movb	%al, (%r14)
	jmp	.L435
.L436:
	jne	.L437
	movzbl	(%r12), %eax
	movb	%al, (%rbx)
	jmp	.L437
.L432:
	movq	%rsi, %rax
	subq	%r15, %rax
	movq	%rax, 24(%rsp)
	movq	%rax, 8(%rsp)
	movabsq	$9223372036854775807, %rax
	movq	%rax, 16(%rsp)
	jmp	.L439
	.cfi_endproc
.LFE3608:
	.size	_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh, .-_ZNSt6vectorIhSaIhEE14_M_fill_insertEN9__gnu_cxx17__normal_iteratorIPhS1_EEmRKh
	.section	.rodata._ZNSt6vectorIiSaIiEE17_M_default_appendEm.str1.1,"aMS",@progbits,1
.LC13:
	.string	"vector::_M_default_append"
	.section	.text._ZNSt6vectorIiSaIiEE17_M_default_appendEm,"axG",@progbits,_ZNSt6vectorIiSaIiEE17_M_default_appendEm,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE17_M_default_appendEm
	.type	_ZNSt6vectorIiSaIiEE17_M_default_appendEm, @function
_ZNSt6vectorIiSaIiEE17_M_default_appendEm:
.LFB3649:
	.cfi_startproc
	testq	%rsi, %rsi
	je	.L463
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %rbp
	movq	%rsi, %rbx
	movq	8(%rdi), %rdx
	movq	(%rdi), %r15
	movq	%rdx, %r14
	subq	%r15, %r14
	movq	%r14, %r12
	sarq	$2, %r12
	movabsq	$2305843009213693951, %rax
	subq	%r12, %rax
	movq	%rax, %rcx
	movq	16(%rdi), %rax
	subq	%rdx, %rax
	sarq	$2, %rax
	cmpq	%rsi, %rax
	jb	.L447
	movl	$0, (%rdx)
	leaq	4(%rdx), %rsi
	subq	$1, %rbx
	je	.L448
	leaq	(%rsi,%rbx,4), %rcx
	movq	%rsi, %rax
.L449:
	movl	$0, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rcx
	jne	.L449
	subq	%rdx, %rcx
	leaq	-4(%rsi,%rcx), %rsi
.L448:
	movq	%rsi, 8(%rbp)
.L445:
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L447:
	.cfi_restore_state
	cmpq	%rsi, %rcx
	jb	.L466
	cmpq	%r12, %rsi
	movq	%r12, %rax
	cmovnb	%rsi, %rax
	addq	%r12, %rax
	jc	.L458
	movabsq	$2305843009213693951, %rdx
	cmpq	%rdx, %rax
	cmovbe	%rax, %rdx
	movq	%rdx, 8(%rsp)
	movl	$0, %r13d
	testq	%rax, %rax
	je	.L452
	jmp	.L451
.L466:
	leaq	.LC13(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L458:
	movabsq	$2305843009213693951, %rax
	movq	%rax, 8(%rsp)
.L451:
	movq	8(%rsp), %rax
	leaq	0(,%rax,4), %rdi
	call	_Znwm@PLT
	movq	%rax, %r13
.L452:
	leaq	0(%r13,%r14), %rax
	movl	$0, (%rax)
	movq	%rbx, %rdx
	subq	$1, %rdx
	je	.L453
	addq	$4, %rax
	leaq	(%rax,%rdx,4), %rdx
.L454:
	movl	$0, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L454
.L453:
	testq	%r14, %r14
	jg	.L467
	testq	%r15, %r15
	je	.L457
	movq	16(%rbp), %rsi
	subq	%r15, %rsi
	jmp	.L456
.L467:
	movq	%r14, %rdx
	movq	%r15, %rsi
	movq	%r13, %rdi
	call	memmove@PLT
	movq	16(%rbp), %rsi
	subq	%r15, %rsi
.L456:
	movq	%r15, %rdi
	call	_ZdlPvm@PLT
.L457:
	movq	%r13, 0(%rbp)
	addq	%r12, %rbx
	leaq	0(%r13,%rbx,4), %rax
	movq	%rax, 8(%rbp)
	movq	8(%rsp), %rax
	leaq	0(%r13,%rax,4), %rax
	movq	%rax, 16(%rbp)
	jmp	.L445
.L463:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE3649:
	.size	_ZNSt6vectorIiSaIiEE17_M_default_appendEm, .-_ZNSt6vectorIiSaIiEE17_M_default_appendEm
	.section	.text._ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev,"axG",@progbits,_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED5Ev,comdat
	.align 2
	.weak	_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev
	.type	_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev, @function
_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev:
.LFB3663:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %r12
	movq	8(%rdi), %rbp
	movq	(%rdi), %rbx
	cmpq	%rbx, %rbp
	jne	.L471
.L469:
	movq	(%r12), %rdi
	testq	%rdi, %rdi
	je	.L468
	movq	16(%r12), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L468:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L470:
	.cfi_restore_state
	addq	$8, %rbx
	cmpq	%rbx, %rbp
	je	.L469
.L471:
	cmpq	$0, (%rbx)
	je	.L470
	movq	%rbx, %rdi
	call	_ZNSt15__exception_ptr13exception_ptr10_M_releaseEv@PLT
	jmp	.L470
	.cfi_endproc
.LFE3663:
	.size	_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev, .-_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev
	.weak	_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED1Ev
	.set	_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED1Ev,_ZNSt6vectorINSt15__exception_ptr13exception_ptrESaIS1_EED2Ev
	.section	.text._ZNSt6vectorISt6threadSaIS0_EED2Ev,"axG",@progbits,_ZNSt6vectorISt6threadSaIS0_EED5Ev,comdat
	.align 2
	.weak	_ZNSt6vectorISt6threadSaIS0_EED2Ev
	.type	_ZNSt6vectorISt6threadSaIS0_EED2Ev, @function
_ZNSt6vectorISt6threadSaIS0_EED2Ev:
.LFB3675:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	8(%rdi), %rdx
	movq	(%rdi), %rcx
	cmpq	%rcx, %rdx
	je	.L476
	movq	%rcx, %rax
.L478:
	cmpq	$0, (%rax)
	jne	.L482
	addq	$8, %rax
	cmpq	%rax, %rdx
	jne	.L478
.L476:
	testq	%rcx, %rcx
	je	.L475
	movq	16(%rdi), %rsi
	subq	%rcx, %rsi
	movq	%rcx, %rdi
	call	_ZdlPvm@PLT
.L475:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L482:
	.cfi_restore_state
	call	_ZSt9terminatev@PLT
	.cfi_endproc
.LFE3675:
	.size	_ZNSt6vectorISt6threadSaIS0_EED2Ev, .-_ZNSt6vectorISt6threadSaIS0_EED2Ev
	.weak	_ZNSt6vectorISt6threadSaIS0_EED1Ev
	.set	_ZNSt6vectorISt6threadSaIS0_EED1Ev,_ZNSt6vectorISt6threadSaIS0_EED2Ev
	.section	.text._ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj,"axG",@progbits,_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj,comdat
	.align 2
	.weak	_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj
	.type	_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj, @function
_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj:
.LFB3713:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movq	%rsi, %rcx
	movq	%rdx, %rbp
	movq	(%rdi), %rax
	movq	16(%rdi), %rdx
	subq	%rax, %rdx
	sarq	$2, %rdx
	cmpq	%rsi, %rdx
	jb	.L507
	movq	8(%rdi), %rdx
	movq	%rdx, %rsi
	subq	%rax, %rsi
	sarq	$2, %rsi
	cmpq	%rcx, %rsi
	jnb	.L490
	movl	0(%rbp), %esi
	cmpq	%rdx, %rax
	je	.L491
.L492:
	movl	%esi, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L492
.L491:
	movq	8(%rbx), %rax
	movq	%rax, %rsi
	subq	(%rbx), %rsi
	sarq	$2, %rsi
	movq	%rax, %rdx
	subq	%rsi, %rcx
	je	.L493
	leaq	(%rax,%rcx,4), %rdx
	movl	0(%rbp), %ecx
	cmpq	%rax, %rdx
	je	.L500
.L494:
	movl	%ecx, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L494
.L493:
	movq	%rdx, 8(%rbx)
.L483:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L507:
	.cfi_restore_state
	movq	%rsi, %rax
	shrq	$61, %rax
	jne	.L508
	testq	%rsi, %rsi
	je	.L497
	leaq	0(,%rsi,4), %r12
	movq	%r12, %rdi
	call	_Znwm@PLT
	leaq	(%rax,%r12), %rcx
	movl	0(%rbp), %esi
	cmpq	%rax, %rcx
	je	.L498
	movq	%rax, %rdx
.L487:
	movl	%esi, (%rdx)
	addq	$4, %rdx
	cmpq	%rdx, %rcx
	jne	.L487
.L486:
	movq	(%rbx), %rdi
	movq	16(%rbx), %rsi
	movq	%rax, (%rbx)
	movq	%rcx, 8(%rbx)
	movq	%rcx, 16(%rbx)
	testq	%rdi, %rdi
	je	.L483
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L483
.L508:
	leaq	.LC11(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L497:
	movl	$0, %eax
	movl	$0, %ecx
	jmp	.L486
.L498:
	movq	%rax, %rcx
	jmp	.L486
.L500:
	movq	%rax, %rdx
	jmp	.L493
.L490:
	movq	%rax, %rdx
	testq	%rcx, %rcx
	je	.L495
	leaq	(%rax,%rcx,4), %rdx
	movl	0(%rbp), %ecx
	cmpq	%rdx, %rax
	je	.L495
.L496:
	movl	%ecx, (%rax)
	addq	$4, %rax
	cmpq	%rax, %rdx
	jne	.L496
.L495:
	cmpq	%rdx, 8(%rbx)
	je	.L483
	movq	%rdx, 8(%rbx)
	jmp	.L483
	.cfi_endproc
.LFE3713:
	.size	_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj, .-_ZNSt6vectorIjSaIjEE14_M_fill_assignEmRKj
	.section	.text._ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_,"axG",@progbits,_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_
	.type	_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_, @function
_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_:
.LFB3836:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, 8(%rsp)
	movq	8(%rdi), %rbp
	movq	(%rdi), %r13
	movq	%rbp, %rax
	subq	%r13, %rax
	sarq	$3, %rax
	movabsq	$1152921504606846975, %rdx
	cmpq	%rdx, %rax
	je	.L526
	movq	%rdi, %rbx
	cmpq	%r13, %rbp
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L512
	movabsq	$1152921504606846975, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %r15
	subq	%r13, %r15
	movl	$0, %r12d
	testq	%rax, %rax
	je	.L513
	jmp	.L520
.L526:
	leaq	.LC10(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L527:
	movq	%r15, %rdx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	leaq	8(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L515
	addq	%rbp, %r15
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
	jmp	.L519
.L512:
	movq	(%rsp), %r15
	subq	%r13, %r15
	movabsq	$1152921504606846975, %r14
.L520:
	leaq	0(,%r14,8), %rdi
	call	_Znwm@PLT
	movq	%rax, %r12
.L513:
	movq	8(%rsp), %rax
	movq	(%rax), %rax
	movq	%rax, (%r12,%r15)
	testq	%r15, %r15
	jg	.L527
	leaq	8(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L517
.L515:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r15, %rdi
	call	memcpy@PLT
.L517:
	addq	%rbp, %r15
	testq	%r13, %r13
	je	.L518
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
.L519:
	movq	%r13, %rdi
	call	_ZdlPvm@PLT
.L518:
	movq	%r12, (%rbx)
	movq	%r15, 8(%rbx)
	leaq	(%r12,%r14,8), %rax
	movq	%rax, 16(%rbx)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3836:
	.size	_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_, .-_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_
	.section	.text._ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_,"axG",@progbits,_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_
	.type	_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_, @function
_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_:
.LFB3514:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	movq	8(%rdi), %rax
	cmpq	16(%rdi), %rax
	je	.L529
	movq	(%rsi), %rdx
	movq	%rdx, (%rax)
	addq	$8, 8(%rdi)
.L530:
	movq	8(%rbx), %rax
	subq	$8, %rax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L529:
	.cfi_restore_state
	movq	%rsi, %rdx
	movq	%rax, %rsi
	call	_ZNSt6vectorImSaImEE17_M_realloc_insertIJmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_@PLT
	jmp	.L530
	.cfi_endproc
.LFE3514:
	.size	_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_, .-_ZNSt6vectorImSaImEE12emplace_backIJmEEERmDpOT_
	.section	.text._ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_,"axG",@progbits,_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_,comdat
	.align 2
	.weak	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_
	.type	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_, @function
_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_:
.LFB3877:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rsi, (%rsp)
	movq	%rdx, 8(%rsp)
	movq	8(%rdi), %rbp
	movq	(%rdi), %r13
	movq	%rbp, %rax
	subq	%r13, %rax
	sarq	$2, %rax
	movabsq	$2305843009213693951, %rdx
	cmpq	%rdx, %rax
	je	.L549
	movq	%rdi, %rbx
	cmpq	%r13, %rbp
	movl	$1, %edx
	cmovne	%rax, %rdx
	addq	%rdx, %rax
	jc	.L535
	movabsq	$2305843009213693951, %r14
	cmpq	%r14, %rax
	cmovbe	%rax, %r14
	movq	(%rsp), %r15
	subq	%r13, %r15
	movl	$0, %r12d
	testq	%rax, %rax
	je	.L536
	jmp	.L543
.L549:
	leaq	.LC10(%rip), %rdi
	call	_ZSt20__throw_length_errorPKc@PLT
.L550:
	movq	%r15, %rdx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	leaq	4(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jg	.L538
	addq	%rbp, %r15
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
	jmp	.L542
.L535:
	movq	(%rsp), %r15
	subq	%r13, %r15
	movabsq	$2305843009213693951, %r14
.L543:
	leaq	0(,%r14,4), %rdi
	call	_Znwm@PLT
	movq	%rax, %r12
.L536:
	movq	8(%rsp), %rax
	movl	(%rax), %eax
	movl	%eax, (%r12,%r15)
	testq	%r15, %r15
	jg	.L550
	leaq	4(%r12,%r15), %r15
	movq	(%rsp), %rax
	subq	%rax, %rbp
	testq	%rbp, %rbp
	jle	.L540
.L538:
	movq	%rbp, %rdx
	movq	(%rsp), %rsi
	movq	%r15, %rdi
	call	memcpy@PLT
.L540:
	addq	%rbp, %r15
	testq	%r13, %r13
	je	.L541
	movq	16(%rbx), %rsi
	subq	%r13, %rsi
.L542:
	movq	%r13, %rdi
	call	_ZdlPvm@PLT
.L541:
	movq	%r12, (%rbx)
	movq	%r15, 8(%rbx)
	leaq	(%r12,%r14,4), %rax
	movq	%rax, 16(%rbx)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3877:
	.size	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_, .-_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_
	.text
	.align 2
	.type	_ZN12_GLOBAL__N_15Slice12finish_blockERKNS_5BlockE, @function
_ZN12_GLOBAL__N_15Slice12finish_blockERKNS_5BlockE:
.LFB2776:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$24, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdi, %rbx
	movq	%rsi, %rbp
	movl	156(%rdi), %eax
	leal	(%rax,%rax), %r8d
	movq	%rsi, %r10
	leaq	32(%rdi), %rsi
	movq	%rdi, %r9
	leaq	104(%rdi), %r11
	movq	%rbp, %rdi
.L552:
	movl	$0, %edx
.L553:
	movl	208(%rdi,%rdx,4), %ecx
	movl	%edx, %eax
	sarl	$3, %eax
	addl	%r8d, %eax
	cltq
	movslq	16(%rbx), %r12
	imulq	%r12, %rax
	movslq	160(%rbx), %r13
	movq	%rdx, %r12
	andl	$7, %r12d
	addq	%r13, %rax
	addq	%r12, %rax
	movq	(%rsi), %r13
	movl	%ecx, 0(%r13,%rax,4)
	addq	$1, %rdx
	cmpq	$16, %rdx
	jne	.L553
	addq	$64, %rdi
	addq	$24, %rsi
	cmpq	%r11, %rsi
	jne	.L552
	movl	0(%rbp), %edi
	movl	$0, %esi
	movl	$0, %r8d
	jmp	.L555
.L573:
	shrl	$2, %eax
	je	.L566
	movl	$0, %r11d
.L559:
	addl	$1, %r11d
	shrl	%eax
	jne	.L559
.L558:
	movq	(%rbx), %rax
	movl	(%rax), %eax
	addl	$3, %eax
	cmpl	%r11d, %eax
	cmovle	%eax, %r11d
.L556:
	movl	160(%rbx), %r12d
	leal	7(%r12), %eax
	testl	%r12d, %r12d
	cmovns	%r12d, %eax
	sarl	$3, %eax
	cltq
	leaq	(%rax,%rax,2), %rax
	leaq	(%rdx,%rax,4), %rax
	addq	%rsi, %rax
	movq	104(%rbx), %r12
	movl	%r11d, (%r12,%rax,4)
	addq	$1, %rdx
	addq	$16, %rcx
	cmpq	$4, %rdx
	je	.L572
.L560:
	movl	180(%r9,%rdx,4), %r11d
	cmpl	$2, %edi
	ja	.L556
	movl	$0, %r11d
	movl	%r8d, %r12d
.L557:
	movl	%r12d, %eax
	addl	16(%rcx,%r11,4), %eax
	movl	%eax, %r12d
	addq	$1, %r11
	cmpq	$4, %r11
	jne	.L557
	jmp	.L573
.L566:
	movl	$0, %r11d
	jmp	.L558
.L572:
	addq	$4, %rsi
	addq	$64, %r10
	addq	$16, %r9
	cmpq	$12, %rsi
	je	.L561
.L555:
	movq	%r10, %rcx
	movl	$0, %edx
	jmp	.L560
.L561:
	movq	136(%rbx), %rsi
	cmpq	128(%rbx), %rsi
	je	.L574
	movl	-4(%rsi), %eax
.L563:
	addl	452(%rbp), %eax
	movq	(%rbx), %rdx
	subl	120(%rdx), %eax
	movl	$32767, %edx
	cmpl	%edx, %eax
	cmovg	%edx, %eax
	movl	$-32768, %edx
	cmpl	%edx, %eax
	cmovl	%edx, %eax
	movl	%eax, 12(%rsp)
	cmpq	144(%rbx), %rsi
	je	.L564
	movl	%eax, (%rsi)
	addq	$4, 136(%rbx)
.L565:
	movl	452(%rbp), %eax
	addl	%eax, 228(%rbx)
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L574:
	.cfi_restore_state
	movq	(%rbx), %rax
	movl	104(%rax), %eax
	jmp	.L563
.L564:
	leaq	12(%rsp), %rdx
	leaq	128(%rbx), %rdi
	call	_ZNSt6vectorIiSaIiEE17_M_realloc_insertIJiEEEvN9__gnu_cxx17__normal_iteratorIPiS1_EEDpOT_@PLT
	jmp	.L565
	.cfi_endproc
.LFE2776:
	.size	_ZN12_GLOBAL__N_15Slice12finish_blockERKNS_5BlockE, .-_ZN12_GLOBAL__N_15Slice12finish_blockERKNS_5BlockE
	.type	_ZN12_GLOBAL__N_112decode_sliceERKNS_6FormatERK9SchConfigiRKSt6vectorIhSaIhEEmiPS6_IiSaIiEEPS6_I9BlockInfoSaISE_EEPS6_I11SchDecTraceSaISI_EERNS_11DecodeFlagsE, @function
_ZN12_GLOBAL__N_112decode_sliceERKNS_6FormatERK9SchConfigiRKSt6vectorIhSaIhEEmiPS6_IiSaIiEEPS6_I9BlockInfoSaISE_EEPS6_I11SchDecTraceSaISI_EERNS_11DecodeFlagsE:
.LFB2835:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA2835
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$1368, %rsp
	.cfi_def_cfa_offset 1424
	movq	%rdi, 80(%rsp)
	movq	%rsi, 200(%rsp)
	movl	%edx, %eax
	movl	%edx, 212(%rsp)
	movq	%rcx, 32(%rsp)
	movq	%r8, 56(%rsp)
	movl	%r9d, 216(%rsp)
	movq	%rdi, 1120(%rsp)
	movq	%rsi, 1128(%rsp)
	movl	%edx, 1136(%rsp)
	movl	12(%rsi), %ecx
	movl	%ecx, 1140(%rsp)
	movq	$0, 1152(%rsp)
	movq	$0, 1160(%rsp)
	movq	$0, 1168(%rsp)
	movq	$0, 1176(%rsp)
	movq	$0, 1184(%rsp)
	movq	$0, 1192(%rsp)
	movq	$0, 1200(%rsp)
	movq	$0, 1208(%rsp)
	movq	$0, 1216(%rsp)
	movq	$0, 1224(%rsp)
	movq	$0, 1232(%rsp)
	movq	$0, 1240(%rsp)
	movq	$0, 1248(%rsp)
	movq	$0, 1256(%rsp)
	movq	$0, 1264(%rsp)
	movl	$0, 1272(%rsp)
	movl	$0, 1276(%rsp)
	movl	$0, 1280(%rsp)
	movl	$0, 1284(%rsp)
	movl	$0, 1288(%rsp)
	movl	$0, 1292(%rsp)
	movl	$0, 1296(%rsp)
	pxor	%xmm0, %xmm0
	movups	%xmm0, 1300(%rsp)
	movups	%xmm0, 1316(%rsp)
	movups	%xmm0, 1332(%rsp)
	movl	$0, 1348(%rsp)
	addl	$7, %edx
	testl	%eax, %eax
	cmovns	%eax, %edx
	sarl	$3, %edx
	movl	%edx, 1144(%rsp)
	movl	%ecx, %eax
	shrl	$31, %eax
	addl	%ecx, %eax
	sarl	%eax
	imull	%edx, %eax
	movl	%eax, 1148(%rsp)
	leaq	1120(%rsp), %rax
	movq	%rax, 128(%rsp)
	leaq	1152(%rsp), %rbx
	leaq	1224(%rsp), %rbp
	leaq	1356(%rsp), %r12
	jmp	.L576
.L767:
	addq	$24, %rbx
	cmpq	%rbp, %rbx
	je	.L766
.L576:
	movl	$0, 1356(%rsp)
	movslq	1136(%rsp), %rsi
	movslq	1140(%rsp), %rax
	imulq	%rax, %rsi
	movq	%r12, %rdx
	movq	%rbx, %rdi
.LEHB0:
	call	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi@PLT
	jmp	.L767
.L766:
	movl	$0, 1352(%rsp)
	leaq	1352(%rsp), %rdx
	movslq	1144(%rsp), %rax
	leaq	(%rax,%rax,2), %rsi
	salq	$2, %rsi
	leaq	1224(%rsp), %rdi
	call	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi@PLT
	movslq	1148(%rsp), %rsi
	leaq	1248(%rsp), %rdi
	call	_ZNSt6vectorIiSaIiEE7reserveEm@PLT
.LEHE0:
	jmp	.L768
.L723:
	movq	%rax, %rbx
	leaq	1248(%rsp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	leaq	1224(%rsp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	leaq	1200(%rsp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	leaq	1176(%rsp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	leaq	1152(%rsp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	movq	%rbx, %rdi
.LEHB1:
	call	_Unwind_Resume@PLT
.LEHE1:
.L768:
	cmpq	$0, 1440(%rsp)
	je	.L579
	leaq	416(%rsp), %rdi
	movl	$51, %ecx
	movl	$0, %eax
	rep stosq
	movl	$0, (%rdi)
	leaq	416(%rsp), %rdx
	movslq	1148(%rsp), %rsi
	movq	1440(%rsp), %rdi
.LEHB2:
	call	_ZNSt6vectorI11SchDecTraceSaIS0_EE14_M_fill_assignEmRKS0_@PLT
.LEHE2:
.L579:
	leaq	960(%rsp), %rax
	movq	%rax, 104(%rsp)
	leaq	1120(%rsp), %rbx
	movq	%rbx, 192(%rsp)
.L580:
	movq	$0, (%rax)
	movq	$0, 8(%rax)
	movq	$0, 16(%rax)
	movq	$0, 24(%rax)
	movb	$0, 32(%rax)
	addq	$40, %rax
	movq	192(%rsp), %rbx
	cmpq	%rbx, %rax
	jne	.L580
	movq	80(%rsp), %rbx
	movl	88(%rbx), %eax
	movl	112(%rbx), %ebx
	movl	%ebx, 168(%rsp)
	movl	$0, 900(%rsp)
	movl	$0, 904(%rsp)
	movl	$0, 908(%rsp)
	movl	$0, 912(%rsp)
	movl	$20, 884(%rsp)
	movl	%eax, 896(%rsp)
	movl	%eax, 892(%rsp)
	movl	%eax, 888(%rsp)
	cmpl	$0, 1148(%rsp)
	jle	.L762
	movq	$0, 120(%rsp)
	movl	$0, 12(%rsp)
	movabsq	$3074457345618258603, %r13
	jmp	.L693
.L583:
	movq	1248(%rsp), %rax
	movq	120(%rsp), %rbx
	movl	-32(%rax,%rbx,4), %r8d
	movq	1128(%rsp), %r9
	leaq	34(%r9), %rax
	leaq	64(%r9), %rdi
	movl	$0, %ecx
.L586:
	movswl	(%rax), %esi
	cmpl	%esi, %r8d
	setge	%sil
	movzbl	%sil, %esi
	addl	%esi, %ecx
	addq	$2, %rax
	cmpq	%rdi, %rax
	jne	.L586
	movslq	%ecx, %rcx
	movzbl	64(%r9,%rcx), %eax
	movq	1120(%rsp), %rcx
	movl	8(%rcx), %ecx
	cmpl	%ecx, %eax
	cmovg	%ecx, %eax
	jmp	.L584
.L589:
	movl	(%rcx,%rax), %edx
.L590:
	movl	%edx, 180(%rsi,%rax)
	addq	$4, %rax
	cmpq	$16, %rax
	je	.L769
.L591:
	testl	%r12d, %r12d
	jne	.L589
	movl	%r10d, %edx
	subl	%r8d, %edx
	movl	$0, %r14d
	cmovs	%r14d, %edx
	jmp	.L590
.L769:
	addl	$1, %edi
	cmpl	$3, %edi
	je	.L770
	testl	%edi, %edi
	movl	%ebp, %r8d
	cmove	%ebx, %r8d
	addq	$16, %rsi
	addq	$4, %r9
	addq	$16, %rcx
.L587:
	movl	%r8d, 168(%r11,%r9)
	movl	$0, %eax
	jmp	.L591
.L770:
	leaq	416(%rsp), %rdi
	movl	$58, %ecx
	movl	$0, %eax
	rep stosq
	movl	$3, 416(%rsp)
	movq	$0, 48(%rsp)
	leaq	960(%rsp), %rax
	movq	%rax, 184(%rsp)
	jmp	.L655
.L594:
	addq	$1, %rax
	addl	$8, %ecx
	cmpl	$48, %ecx
	je	.L771
.L595:
	cmpq	%rsi, %rax
	jnb	.L594
	movzbl	(%r8,%rax), %edx
	salq	%cl, %rdx
	orq	%rdx, %rdi
	jmp	.L594
.L771:
	movq	%rdi, 224(%rsp)
	movq	8(%r12), %rsi
	cmpq	16(%r12), %rsi
	je	.L596
	movq	%rdi, (%rsi)
	addq	$8, %rsi
	movq	%rsi, 8(%r12)
.L597:
	addl	$1, 12(%rsp)
	addl	$48, %ebx
	movq	24(%rsp), %rax
	movl	%ebx, 900(%rsp,%rax,4)
	addq	$6, %rbp
	cmpl	%r15d, %ebx
	jge	.L598
.L601:
	movl	12(%rsp), %edi
	cmpl	%edi, 168(%rsp)
	jle	.L598
	movq	32(%rsp), %rax
	movq	(%rax), %r8
	movq	8(%rax), %rax
	movq	%rax, 16(%rsp)
	movq	%rax, %rsi
	subq	%r8, %rsi
	movq	%rbp, %rax
	movl	$0, %ecx
	movl	$0, %edi
	jmp	.L595
.L596:
	movq	40(%rsp), %rdx
	movq	%r12, %rdi
.LEHB3:
	call	_ZNSt6vectorImSaImEE17_M_realloc_insertIJRKmEEEvN9__gnu_cxx17__normal_iteratorIPmS1_EEDpOT_@PLT
	jmp	.L597
.L598:
	addq	$1, 24(%rsp)
	movq	24(%rsp), %rax
	addq	$40, %r14
	cmpl	$3, %eax
	jg	.L600
.L593:
	movq	24(%rsp), %rax
	movl	900(%rsp,%rax,4), %ebx
	movl	884(%rsp,%rax,4), %r15d
	cmpl	%r15d, %ebx
	jge	.L598
	movq	%r14, %r12
	movl	12(%rsp), %eax
	leal	(%rax,%rax,2), %ebp
	addl	%ebp, %ebp
	movslq	%ebp, %rbp
	movq	56(%rsp), %rax
	addq	%rax, %rbp
	jmp	.L601
.L600:
	movl	$0, 224(%rsp)
	movl	$0, 228(%rsp)
	movl	$0, 232(%rsp)
	movl	$0, 236(%rsp)
	cmpl	$0, 64(%rsp)
	je	.L772
.L602:
	movl	416(%rsp), %edx
	leaq	416(%rsp), %rbp
	movq	48(%rsp), %rax
	leaq	0(,%rax,4), %r15
	salq	$4, %rax
	movq	%rax, 88(%rsp)
	leaq	0(%rbp,%r15), %rax
	movq	%rax, 40(%rsp)
	movq	104(%rsp), %r10
	movl	$0, %edi
	leaq	228(%rsp), %rax
	movq	%rax, 72(%rsp)
	movl	%edx, %r11d
	movq	%rbp, 136(%rsp)
	movq	%rbp, %r9
	movq	%r15, 96(%rsp)
	jmp	.L653
.L772:
	movq	984(%rsp), %rdi
	movq	%rdi, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rdi, %rax
	sarq	$63, %rax
	movq	%rdx, %rsi
	subq	%rax, %rsi
	leaq	1(%rdi), %rcx
	movq	960(%rsp), %r9
	movq	968(%rsp), %r8
	subq	%r9, %r8
	sarq	$3, %r8
	cmpq	%r8, %rsi
	jge	.L773
	movq	%rdi, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rdi, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	movq	%rdi, %rdx
	subq	%rax, %rdx
	movq	(%r9,%rsi,8), %rax
	btq	%rdx, %rax
	jnc	.L604
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movq	%rdx, %r10
	leaq	2(%rdi), %rsi
	cmpq	%rdx, %r8
	jle	.L774
	movq	%rcx, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rcx, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r9,%r10,8), %rax
	btq	%rcx, %rax
	jnc	.L610
	movq	%rsi, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rsi, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movq	%rdx, %r10
	leaq	3(%rdi), %rcx
	movq	%rcx, 984(%rsp)
	cmpq	%rdx, %r8
	jle	.L775
	movq	%rsi, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rsi, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rsi
	movq	(%r9,%r10,8), %rax
	btq	%rsi, %rax
	jnc	.L616
	movl	$4, 416(%rsp)
	movabsq	$3074457345618258603, %rdx
	movq	%rcx, %rax
	imulq	%rdx
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movq	%rdx, %r10
	leaq	4(%rdi), %rsi
	movq	%rsi, 984(%rsp)
	cmpq	%rdx, %r8
	jle	.L776
	movabsq	$3074457345618258603, %rdx
	movq	%rcx, %rax
	imulq	%rdx
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rcx, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r9,%r10,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	movl	%eax, 420(%rsp)
	je	.L608
	movl	64(%rsp), %r11d
	movl	$0, %ebx
	movl	$0, %ebp
	movabsq	$3074457345618258603, %r12
	movl	$1, %r14d
	movl	$0, %r15d
	jmp	.L620
.L773:
	movb	$1, 992(%rsp)
.L604:
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	movq	%rdx, %rsi
	subq	%rax, %rsi
	leaq	2(%rdi), %rax
	movq	%rax, 984(%rsp)
	cmpq	%rsi, %r8
	jle	.L777
	movq	%rcx, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rcx, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r9,%rsi,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
.L607:
	movl	%eax, 416(%rsp)
.L608:
	movl	984(%rsp), %eax
	subl	%edi, %eax
	movl	%eax, 816(%rsp)
	movl	%eax, 224(%rsp)
	jmp	.L602
.L777:
	movb	$1, 992(%rsp)
	movl	$0, %eax
	jmp	.L607
.L774:
	movb	$1, 992(%rsp)
.L610:
	movl	$2, 416(%rsp)
	movl	64(%rsp), %r11d
	movl	$0, %r12d
	movl	$0, %ebp
	movl	$1, %r14d
	movl	$0, %r15d
	jmp	.L613
.L707:
	movl	%r14d, %r12d
	movl	%r15d, %eax
.L612:
	movl	%r11d, %ecx
	sall	%cl, %eax
	orl	%eax, %ebp
	addl	$1, %r11d
	cmpl	$5, %r11d
	je	.L778
.L613:
	movq	%rsi, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rsi, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movq	%rsi, %rcx
	addq	$1, %rsi
	cmpq	%rdx, %r8
	jle	.L707
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r9,%rdx,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	jmp	.L612
.L778:
	movq	%rsi, 984(%rsp)
	testb	%r12b, %r12b
	je	.L614
	movb	$1, 992(%rsp)
.L614:
	subl	$16, %ebp
	movl	%ebp, 424(%rsp)
	jmp	.L608
.L775:
	movb	$1, 992(%rsp)
.L616:
	movl	$3, 416(%rsp)
	jmp	.L608
.L776:
	movb	$1, 992(%rsp)
	movl	$0, 420(%rsp)
	jmp	.L608
.L708:
	movl	%r14d, %ebx
	movl	%r15d, %eax
.L619:
	movl	%r11d, %ecx
	sall	%cl, %eax
	orl	%eax, %ebp
	addl	$1, %r11d
	cmpl	$16, %r11d
	je	.L779
.L620:
	movq	%rsi, %rax
	imulq	%r12
	sarq	$3, %rdx
	movq	%rsi, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movq	%rsi, %rcx
	addq	$1, %rsi
	cmpq	%rdx, %r8
	jle	.L708
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r9,%rdx,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	jmp	.L619
.L779:
	movq	%rsi, 984(%rsp)
	testb	%bl, %bl
	je	.L621
	movb	$1, 992(%rsp)
.L621:
	movl	%ebp, 428(%rsp)
	jmp	.L608
.L622:
	movq	80(%rsp), %rax
	movl	72(%rax,%rdi), %ebx
	movq	88(%rsp), %rax
	leaq	(%r9,%rax), %r12
	movl	$0, %r15d
	movl	$0, %ebp
	movl	%r11d, 16(%rsp)
	movq	%r8, 24(%rsp)
	movq	%r10, 144(%rsp)
	jmp	.L629
.L780:
	movb	$1, 72(%rsi)
	movl	%ebp, %eax
.L627:
	movl	%r10d, %ecx
	sall	%cl, %eax
	orl	%eax, %r11d
	addl	$1, %r10d
	cmpl	%r10d, %ebx
	je	.L625
.L628:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rdx, %r8
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %r8
	leaq	1(%rcx), %rax
	movq	%rax, 64(%rsi)
	movq	40(%rsi), %r14
	movq	48(%rsi), %rax
	subq	%r14, %rax
	sarq	$3, %rax
	cmpq	%rax, %r8
	jge	.L780
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r14,%r8,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	jmp	.L627
.L709:
	movl	$0, %r11d
.L625:
	movl	%r11d, 16(%r12,%r15,4)
	addq	$1, %r15
	cmpq	$4, %r15
	je	.L781
.L629:
	testl	%ebx, %ebx
	jle	.L709
	movl	$0, %r11d
	movl	$0, %r10d
	jmp	.L628
.L781:
	movl	16(%rsp), %r11d
	movq	24(%rsp), %r8
	movq	144(%rsp), %r10
	jmp	.L630
.L623:
	cmpl	$0, 64(%rsp)
	jne	.L630
	movq	80(%rsp), %rax
	movl	12(%rax,%rdi), %r15d
	testl	%r15d, %r15d
	jle	.L631
	movl	64(%rsp), %ebp
	movl	$0, %r14d
	jmp	.L634
.L632:
	movq	%rcx, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rcx, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r12,%rbx,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
.L633:
	movl	%ebp, %ecx
	sall	%cl, %eax
	orl	%eax, %r14d
	addl	$1, %ebp
	cmpl	%ebp, %r15d
	je	.L782
.L634:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	movq	%rdx, %rbx
	subq	%rax, %rbx
	leaq	1(%rcx), %rax
	movq	%rax, 64(%rsi)
	movq	40(%rsi), %r12
	movq	48(%rsi), %rax
	subq	%r12, %rax
	sarq	$3, %rax
	cmpq	%rax, %rbx
	jl	.L632
	movb	$1, 72(%rsi)
	movl	$0, %eax
	jmp	.L633
.L782:
	movl	%r14d, 16(%r9)
	cmpl	$0, 420(%rsp)
	je	.L630
	movl	64(%rsp), %r14d
	movl	$0, %r12d
	jmp	.L637
.L635:
	movq	%rcx, %rax
	imulq	%r13
	movq	%rdx, %rax
	sarq	$3, %rax
	movq	%rcx, %rdx
	sarq	$63, %rdx
	subq	%rdx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	0(%rbp,%rbx,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
.L636:
	movl	%r14d, %ecx
	sall	%cl, %eax
	orl	%eax, %r12d
	addl	$1, %r14d
	cmpl	%r14d, %r15d
	je	.L705
.L637:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	movq	%rdx, %rbx
	subq	%rax, %rbx
	leaq	1(%rcx), %rax
	movq	%rax, 64(%rsi)
	movq	40(%rsi), %rbp
	movq	48(%rsi), %rax
	subq	%rbp, %rax
	sarq	$3, %rax
	cmpq	%rax, %rbx
	jl	.L635
	movb	$1, 72(%rsi)
	movl	$0, %eax
	jmp	.L636
.L638:
	movq	(%rcx,%rdx,8), %rax
	btq	%r8, %rax
	jnc	.L639
	addl	$1, %r10d
	cmpl	$8, %r10d
	je	.L641
.L640:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	movq	%rcx, %r8
	subq	%rax, %r8
	addq	$1, %rcx
	movq	%rcx, 64(%rsi)
	movq	40(%rsi), %rcx
	movq	48(%rsi), %rax
	subq	%rcx, %rax
	sarq	$3, %rax
	cmpq	%rax, %rdx
	jl	.L638
	movb	$1, 72(%rsi)
.L639:
	cmpl	$8, %r10d
	je	.L641
	movl	%ebx, %ecx
	sall	%cl, %r10d
	testl	%ebx, %ebx
	jle	.L711
	movl	$0, %r9d
	movl	$0, %r8d
	movl	%edi, 16(%rsp)
	movl	%r12d, 24(%rsp)
	jmp	.L651
.L641:
	testl	%r12d, %r12d
	jle	.L710
	movl	$0, %r9d
	movl	$0, %r8d
	movl	%edi, 16(%rsp)
	jmp	.L646
.L784:
	movb	$1, 72(%rsi)
	movl	%r14d, %eax
.L645:
	movl	%r8d, %ecx
	sall	%cl, %eax
	orl	%eax, %r9d
	addl	$1, %r8d
	cmpl	%r8d, %r12d
	je	.L783
.L646:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	movq	%rdx, %rdi
	subq	%rax, %rdi
	leaq	1(%rcx), %rax
	movq	%rax, 64(%rsi)
	movq	40(%rsi), %r10
	movq	48(%rsi), %rax
	subq	%r10, %rax
	sarq	$3, %rax
	cmpq	%rax, %rdi
	jge	.L784
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r10,%rdi,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	jmp	.L645
.L783:
	movl	16(%rsp), %edi
	jmp	.L647
.L710:
	movl	$0, %r9d
	jmp	.L647
.L786:
	movb	$1, 72(%rsi)
	movl	%r14d, %eax
.L650:
	movl	%r8d, %ecx
	sall	%cl, %eax
	orl	%eax, %r9d
	addl	$1, %r8d
	cmpl	%r8d, %ebx
	je	.L785
.L651:
	movq	64(%rsi), %rcx
	movq	%rcx, %rax
	imulq	%r13
	movq	%rdx, %rdi
	sarq	$3, %rdi
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdi
	leaq	1(%rcx), %rax
	movq	%rax, 64(%rsi)
	movq	40(%rsi), %r12
	movq	48(%rsi), %rax
	subq	%r12, %rax
	sarq	$3, %rax
	cmpq	%rax, %rdi
	jge	.L786
	movq	%rcx, %rax
	imulq	%r13
	sarq	$3, %rdx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	leaq	(%rdx,%rdx,2), %rax
	salq	$4, %rax
	subq	%rax, %rcx
	movq	(%r12,%rdi,8), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	jmp	.L650
.L785:
	movl	16(%rsp), %edi
	movl	24(%rsp), %r12d
.L648:
	orl	%r10d, %r9d
.L647:
	movl	%r9d, 16(%r15,%rbp,4)
	addq	$1, %rbp
	cmpq	$4, %rbp
	je	.L787
.L652:
	movl	$0, %r10d
	jmp	.L640
.L711:
	movl	$0, %r9d
	jmp	.L648
.L787:
	movq	%r11, %r8
	movl	%edi, %r11d
	movq	144(%rsp), %r10
	movq	152(%rsp), %r9
	movq	160(%rsp), %rdi
.L630:
	movq	64(%rsi), %rax
	subl	%r8d, %eax
	movq	40(%rsp), %rbx
	movl	%eax, 404(%rbx,%rdi,4)
	movq	72(%rsp), %rbx
	movl	%eax, (%rbx,%rdi)
	addq	$40, %r10
	addq	$64, %r9
	addq	$4, %rdi
	cmpq	$12, %rdi
	je	.L788
.L653:
	movq	%r10, %rsi
	movq	64(%r10), %r8
	cmpl	$3, %r11d
	je	.L622
	cmpl	$4, %r11d
	je	.L623
	movq	80(%rsp), %rax
	movl	84(%rax), %r12d
	movq	128(%rsp), %rax
	movq	96(%rsp), %rbx
	addq	%rbx, %rax
	movl	180(%rax,%rdi,4), %ebx
	movq	88(%rsp), %rax
	leaq	(%r9,%rax), %r15
	movl	$0, %ebp
	movl	$0, %r14d
	movq	%r10, 144(%rsp)
	movq	%r9, 152(%rsp)
	movq	%rdi, 160(%rsp)
	movl	%r11d, %edi
	movq	%r8, %r11
	jmp	.L652
.L788:
	movq	136(%rsp), %rbp
	leaq	224(%rsp), %rdx
	movq	112(%rsp), %rax
.L654:
	movl	900(%rsp,%rax,4), %ecx
	subl	(%rdx,%rax,4), %ecx
	movl	%ecx, 900(%rsp,%rax,4)
	addq	$1, %rax
	cmpl	$3, %eax
	jle	.L654
	addq	$1, 48(%rsp)
	movq	48(%rsp), %rax
	cmpq	$4, %rax
	je	.L789
.L655:
	movq	48(%rsp), %rax
	movl	%eax, 64(%rsp)
	testl	%eax, %eax
	setne	%bl
	movzbl	%bl, %ebx
	movq	%rbx, 112(%rsp)
	leaq	(%rbx,%rbx,4), %rax
	movq	184(%rsp), %rdi
	leaq	(%rdi,%rax,8), %r14
	movq	%rbx, 24(%rsp)
	leaq	224(%rsp), %rax
	movq	%rax, 40(%rsp)
	jmp	.L593
.L789:
	movl	816(%rsp), %eax
	movl	%eax, 868(%rsp)
	leaq	48(%rbp), %rcx
	movq	%rbp, %rdx
.L656:
	addl	404(%rdx), %eax
	addl	408(%rdx), %eax
	addl	412(%rdx), %eax
	addl	416(%rdx), %eax
	addq	$16, %rdx
	cmpq	%rcx, %rdx
	jne	.L656
	movl	%eax, 868(%rsp)
	movl	416(%rsp), %eax
	cmpl	$2, %eax
	je	.L657
	jg	.L658
	testl	%eax, %eax
	je	.L659
	cmpl	$1, %eax
	jne	.L661
	leaq	1120(%rsp), %rbx
	movq	%rbx, %rdi
	call	_ZNK12_GLOBAL__N_15Slice14dpcm_predictorEv
	movl	%eax, %esi
	movl	%eax, 424(%rsp)
	leaq	416(%rsp), %rcx
	movl	$0, %edx
	movq	%rbx, %rdi
	call	_ZNK12_GLOBAL__N_15Slice4dpcmEiPA16_KiRNS_5BlockE
	jmp	.L663
.L658:
	cmpl	$3, %eax
	jne	.L661
	movq	176(%rsp), %rbx
	addq	$12, %rbx
	leaq	80(%rbp), %r8
	leaq	272(%rbp), %r12
	movl	$1, %r14d
.L677:
	movl	(%rbx), %r9d
	subl	60(%rbx), %r9d
	leal	-1(%r9), %ecx
	movl	%r14d, %r11d
	sall	%cl, %r11d
	movl	48(%rbx), %r10d
	movl	24(%rbx), %edi
	movl	12(%rbx), %esi
	leaq	-64(%r8), %rdx
	movl	%r9d, %ecx
.L676:
	movl	(%rdx), %eax
	sall	%cl, %eax
	addl	%r11d, %eax
	subl	%r10d, %eax
	cmpl	%edi, %eax
	movl	%edi, %r9d
	cmovle	%eax, %r9d
	cmpl	%esi, %eax
	movl	%r9d, %eax
	cmovl	%esi, %eax
	movl	%eax, 192(%rdx)
	addq	$4, %rdx
	cmpq	%r8, %rdx
	jne	.L676
	addq	$4, %rbx
	addq	$64, %r8
	cmpq	%r12, %r8
	jne	.L677
	jmp	.L663
.L659:
	leaq	416(%rsp), %rsi
	leaq	1120(%rsp), %rdi
	call	_ZNK12_GLOBAL__N_15Slice17transform_inverseERNS_5BlockE
.L663:
	movl	208(%rsp), %eax
	leal	(%rax,%rax), %edi
	movq	1424(%rsp), %rdx
	leaq	72(%rdx), %r8
	movslq	212(%rsp), %rsi
	movslq	172(%rsp), %rcx
.L683:
	movl	$0, %ebx
.L684:
	movl	%ebx, %eax
	sarl	$3, %eax
	addl	%edi, %eax
	cltq
	imulq	%rsi, %rax
	movq	%rbx, %r9
	andl	$7, %r9d
	addq	%r9, %rax
	addq	%rcx, %rax
	movq	(%rdx), %r9
	movl	208(%rbp,%rbx,4), %r10d
	movl	%r10d, (%r9,%rax,4)
	addq	$1, %rbx
	cmpq	$16, %rbx
	jne	.L684
	addq	$64, %rbp
	addq	$24, %rdx
	cmpq	%r8, %rdx
	jne	.L683
	leaq	416(%rsp), %rdx
	leaq	1120(%rsp), %rsi
	leaq	224(%rsp), %r8
	movl	216(%rsp), %ecx
	movq	80(%rsp), %rdi
	call	_ZN12_GLOBAL__N_19fill_infoERKNS_6FormatERKNS_5SliceERKNS_5BlockEiR9BlockInfo
	jmp	.L790
.L657:
	movq	200(%rsp), %rax
	cmpb	$0, 184(%rax)
	je	.L664
	movl	424(%rsp), %r10d
	movl	1136(%rsp), %ecx
	leal	-1(%rcx), %esi
	movl	208(%rsp), %eax
	leal	-2(%rax,%rax), %r9d
	movslq	%ecx, %rcx
	movq	176(%rsp), %rbx
	addq	$48, %rbx
	leaq	224(%rsp), %rdx
	leaq	416(%rsp), %r14
	movq	128(%rsp), %rdi
	movq	%rdx, %r11
	movl	$0, %r12d
	movq	%rbp, 16(%rsp)
	movq	%rdx, %r15
	movl	%eax, %edx
	jmp	.L665
.L792:
	movl	(%rbx), %r8d
.L667:
	movl	%r8d, 0(%rbp,%rax,4)
	addq	$1, %rax
	cmpq	$16, %rax
	je	.L791
.L669:
	testl	%edx, %edx
	je	.L792
	movl	%eax, %r8d
	andl	$7, %r8d
	movl	172(%rsp), %r14d
	addl	%r14d, %r8d
	addl	%r10d, %r8d
	cmpl	%r8d, %esi
	movl	%r8d, %r14d
	cmovle	%esi, %r14d
	testl	%r8d, %r8d
	cmovs	%r12d, %r14d
	movl	%r14d, %r8d
	movl	%eax, %r14d
	sarl	$3, %r14d
	addl	%r9d, %r14d
	movslq	%r14d, %r14
	imulq	%rcx, %r14
	movslq	%r8d, %r8
	addq	%r14, %r8
	movq	32(%rdi), %r14
	movl	(%r14,%r8,4), %r8d
	jmp	.L667
.L791:
	movq	24(%rsp), %r14
	addq	$4, %rbx
	addq	$64, %r11
	addq	$24, %rdi
	cmpq	%r11, %r14
	je	.L713
.L665:
	movq	%r11, %rbp
	movl	$0, %eax
	movq	%r14, 24(%rsp)
	jmp	.L669
.L713:
	movq	16(%rsp), %rbp
	movq	%r15, %rdx
	movq	%rbp, %r12
	movl	$0, %ecx
	leaq	1288(%rsp), %rsi
	movq	%rbp, 24(%rsp)
.L670:
	movl	(%rsi,%rcx), %eax
	movl	%eax, 16(%rsp)
	movq	%rcx, %rax
	salq	$4, %rax
	leaq	(%rax,%rdx), %rbp
	movq	176(%rsp), %rax
	movl	36(%rax,%rcx), %r15d
	movl	24(%rax,%rcx), %r14d
	movl	$0, %ebx
	movq	%rdx, 40(%rsp)
	movq	%rcx, 48(%rsp)
	movq	%rsi, 64(%rsp)
.L672:
	movl	16(%r12,%rbx), %edi
	call	_ZN12_GLOBAL__N_115to_signed_levelEi
	movzbl	16(%rsp), %ecx
	sall	%cl, %eax
	addl	0(%rbp,%rbx), %eax
	cmpl	%r15d, %eax
	movl	%r15d, %edx
	cmovle	%eax, %edx
	cmpl	%r14d, %eax
	movl	%edx, %eax
	cmovl	%r14d, %eax
	movl	%eax, 208(%rbx,%r12)
	addq	$4, %rbx
	cmpq	$64, %rbx
	jne	.L672
	movq	40(%rsp), %rdx
	movq	48(%rsp), %rcx
	movq	64(%rsp), %rsi
	addq	$64, %r12
	addq	$4, %rcx
	cmpq	$12, %rcx
	jne	.L670
	movq	24(%rsp), %rbp
	jmp	.L663
.L664:
	movq	1448(%rsp), %rax
	movb	$1, 1(%rax)
	movq	80(%rsp), %rax
	leaq	48(%rax), %rsi
	leaq	272(%rbp), %rdx
	leaq	464(%rbp), %rdi
.L673:
	movl	(%rsi), %ecx
	leaq	-64(%rdx), %rax
.L674:
	movl	%ecx, (%rax)
	addq	$4, %rax
	cmpq	%rdx, %rax
	jne	.L674
	addq	$4, %rsi
	addq	$64, %rdx
	cmpq	%rdi, %rdx
	jne	.L673
	jmp	.L663
.L661:
	movl	420(%rsp), %edx
	movl	428(%rsp), %ebx
	movq	176(%rsp), %r9
	addq	$24, %r9
	leaq	192(%rbp), %r12
	movq	%rbp, %rdi
	jmp	.L682
.L794:
	btl	%eax, %ebx
	cmovc	%r8d, %ecx
.L680:
	movl	%ecx, 208(%r10,%rax,4)
	addq	$1, %rax
	cmpq	$16, %rax
	je	.L793
.L681:
	movl	%esi, %ecx
	testl	%edx, %edx
	je	.L680
	jmp	.L794
.L793:
	addq	$64, %rdi
	addq	$4, %r9
	cmpq	%r12, %rdi
	je	.L663
.L682:
	movq	%rdi, %r10
	movl	36(%r9), %r11d
	movl	16(%rdi), %ecx
	subl	%r11d, %ecx
	movl	12(%r9), %eax
	movl	(%r9), %r8d
	cmpl	%eax, %ecx
	movl	%eax, %esi
	cmovle	%ecx, %esi
	cmpl	%r8d, %ecx
	cmovl	%r8d, %esi
	movl	20(%rdi), %ecx
	subl	%r11d, %ecx
	cmpl	%eax, %ecx
	cmovle	%ecx, %eax
	cmpl	%r8d, %ecx
	cmovge	%eax, %r8d
	movl	$0, %eax
	jmp	.L681
.L790:
	cmpq	$0, 1432(%rsp)
	je	.L686
	movq	1432(%rsp), %rax
	movq	8(%rax), %rsi
	cmpq	16(%rax), %rsi
	je	.L687
	movdqa	224(%rsp), %xmm1
	movups	%xmm1, (%rsi)
	movdqa	240(%rsp), %xmm2
	movups	%xmm2, 16(%rsi)
	movdqa	256(%rsp), %xmm3
	movups	%xmm3, 32(%rsi)
	movdqa	272(%rsp), %xmm4
	movups	%xmm4, 48(%rsi)
	movdqa	288(%rsp), %xmm5
	movups	%xmm5, 64(%rsi)
	movdqa	304(%rsp), %xmm6
	movups	%xmm6, 80(%rsi)
	movdqa	320(%rsp), %xmm7
	movups	%xmm7, 96(%rsi)
	movdqa	336(%rsp), %xmm1
	movups	%xmm1, 112(%rsi)
	movdqa	352(%rsp), %xmm2
	movups	%xmm2, 128(%rsi)
	movl	368(%rsp), %eax
	movl	%eax, 144(%rsi)
	movq	1432(%rsp), %rax
	addq	$148, 8(%rax)
.L686:
	cmpq	$0, 1440(%rsp)
	jne	.L795
.L688:
	leaq	416(%rsp), %rsi
	leaq	1120(%rsp), %rdi
	call	_ZN12_GLOBAL__N_15Slice12finish_blockERKNS_5BlockE
	jmp	.L796
.L687:
	leaq	224(%rsp), %rdx
	movq	1432(%rsp), %rdi
	call	_ZNSt6vectorI9BlockInfoSaIS0_EE17_M_realloc_insertIJRKS0_EEEvN9__gnu_cxx17__normal_iteratorIPS0_S2_EEDpOT_@PLT
	jmp	.L686
.L795:
	imulq	$412, 120(%rsp), %rbp
	movq	1440(%rsp), %rax
	addq	(%rax), %rbp
	movq	200(%rsp), %rdi
	call	_Z7sch_sprRK9SchConfig@PLT
	movl	%eax, %ecx
	movl	216(%rsp), %eax
	movl	%eax, 0(%rbp)
	cltd
	idivl	%ecx
	movl	%eax, 4(%rbp)
	movl	%edx, 8(%rbp)
	movl	220(%rsp), %eax
	movl	%eax, 12(%rbp)
	movl	208(%rsp), %eax
	movl	%eax, 16(%rbp)
	movl	172(%rsp), %eax
	movl	%eax, 20(%rbp)
	movl	212(%rsp), %eax
	movl	%eax, 24(%rbp)
	movl	416(%rsp), %edx
	movl	%edx, 28(%rbp)
	movl	236(%rsp), %eax
	movl	%eax, 32(%rbp)
	movl	$0, %eax
	cmpl	$4, %edx
	je	.L797
.L689:
	movl	%eax, 36(%rbp)
	movl	424(%rsp), %eax
	movl	%eax, 40(%rbp)
	leaq	348(%rbp), %rdx
	leaq	44(%rbp), %rsi
	leaq	416(%rsp), %rdi
	call	_ZN12_GLOBAL__N_112trace_levelsERKNS_5BlockEPA16_iPj
.LEHE3:
	jmp	.L798
.L797:
	movl	428(%rsp), %eax
	jmp	.L689
.L798:
	leaq	1300(%rsp), %rsi
	leaq	820(%rsp), %rcx
.L690:
	leaq	-16(%rbx), %rax
.L691:
	movl	(%rsi,%rax), %edx
	movl	%edx, 236(%rbp,%rax)
	movl	(%rcx,%rax), %edx
	movl	%edx, 296(%rbp,%rax)
	addq	$4, %rax
	cmpq	%rax, %rbx
	jne	.L691
	addq	$16, %rbx
	cmpq	$64, %rbx
	jne	.L690
	movl	244(%rsp), %eax
	movl	%eax, 284(%rbp)
	movl	248(%rsp), %eax
	movl	%eax, 288(%rbp)
	movl	816(%rsp), %eax
	movl	%eax, 292(%rbp)
	movl	868(%rsp), %eax
	movl	%eax, 344(%rbp)
	jmp	.L688
.L796:
	addq	$1, 120(%rsp)
	movq	120(%rsp), %rax
	cmpl	%eax, 1148(%rsp)
	jle	.L799
.L693:
	movq	120(%rsp), %rbx
	movl	%ebx, %eax
	movl	%ebx, 220(%rsp)
	movl	%ebx, 1272(%rsp)
	cltd
	idivl	1144(%rsp)
	movl	%eax, 208(%rsp)
	movl	%eax, 1276(%rsp)
	leal	0(,%rdx,8), %eax
	movl	%eax, 172(%rsp)
	movl	%eax, 1280(%rsp)
	cmpl	$7, %ebx
	jg	.L583
	movq	1128(%rsp), %rax
	movl	24(%rax), %eax
.L584:
	movq	1120(%rsp), %rbx
	movq	%rbx, 176(%rsp)
	movl	8(%rbx), %ecx
	cmpl	%ecx, %eax
	cmovg	%ecx, %eax
	movl	%eax, 1284(%rsp)
	leal	1(%rax), %esi
	movl	%esi, %ecx
	shrl	$31, %ecx
	addl	%esi, %ecx
	sarl	%ecx
	movl	%ecx, %ebp
	movl	%eax, %ecx
	shrl	$31, %ecx
	addl	%ecx, %eax
	sarl	%eax
	movl	%eax, %ebx
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx), %rcx
	leaq	(%rcx,%rdx), %rax
	salq	$2, %rax
	addq	%rdx, %rcx
	salq	$4, %rcx
	addq	1224(%rsp), %rcx
	movq	%rax, %r9
	movq	128(%rsp), %rsi
	movl	%ebx, %r8d
	movl	$0, %edi
	leaq	1120(%rsp), %rdx
	subq	%rax, %rdx
	movq	%rdx, %r11
	movl	$2, %r10d
	movl	208(%rsp), %r12d
	jmp	.L587
.L799:
	movq	104(%rsp), %rax
	jmp	.L695
.L762:
	movq	104(%rsp), %rax
	jmp	.L695
.L694:
	addq	$40, %rax
	movq	192(%rsp), %rbx
	cmpq	%rbx, %rax
	je	.L800
.L695:
	cmpb	$0, 32(%rax)
	je	.L694
	movq	1448(%rsp), %rbx
	movb	$1, (%rbx)
	jmp	.L694
.L800:
	leaq	1120(%rsp), %rbx
	leaq	960(%rsp), %rbp
	jmp	.L697
.L696:
	cmpq	%rbp, %rbx
	je	.L801
.L697:
	subq	$40, %rbx
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L696
	movq	16(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L696
.L801:
	movq	1248(%rsp), %rdi
	testq	%rdi, %rdi
	je	.L698
	movq	1264(%rsp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L698:
	movq	1224(%rsp), %rdi
	testq	%rdi, %rdi
	je	.L699
	movq	1240(%rsp), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
.L699:
	leaq	1224(%rsp), %rbx
	leaq	1152(%rsp), %rbp
	jmp	.L701
.L700:
	cmpq	%rbp, %rbx
	je	.L802
.L701:
	subq	$24, %rbx
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L700
	movq	16(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L700
.L722:
	movq	%rax, %rbx
	leaq	1120(%rsp), %rbp
	leaq	960(%rsp), %r12
.L703:
	subq	$40, %rbp
	movq	%rbp, %rdi
	call	_ZNSt12_Vector_baseImSaImEED2Ev@PLT
	cmpq	%r12, %rbp
	jne	.L703
.L704:
	leaq	1120(%rsp), %rdi
	call	_ZN12_GLOBAL__N_15SliceD1Ev
	movq	%rbx, %rdi
.LEHB4:
	call	_Unwind_Resume@PLT
.LEHE4:
.L721:
	movq	%rax, %rbx
	jmp	.L704
.L631:
	movl	$0, 16(%r9)
	cmpl	$0, 420(%rsp)
	je	.L630
	movl	$0, %r12d
.L705:
	movl	%r12d, 20(%r9)
	jmp	.L630
.L802:
	addq	$1368, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE2835:
	.globl	__gxx_personality_v0
	.section	.gcc_except_table,"a",@progbits
.LLSDA2835:
	.byte	0xff
	.byte	0xff
	.byte	0x1
	.uleb128 .LLSDACSE2835-.LLSDACSB2835
.LLSDACSB2835:
	.uleb128 .LEHB0-.LFB2835
	.uleb128 .LEHE0-.LEHB0
	.uleb128 .L723-.LFB2835
	.uleb128 0
	.uleb128 .LEHB1-.LFB2835
	.uleb128 .LEHE1-.LEHB1
	.uleb128 0
	.uleb128 0
	.uleb128 .LEHB2-.LFB2835
	.uleb128 .LEHE2-.LEHB2
	.uleb128 .L721-.LFB2835
	.uleb128 0
	.uleb128 .LEHB3-.LFB2835
	.uleb128 .LEHE3-.LEHB3
	.uleb128 .L722-.LFB2835
	.uleb128 0
	.uleb128 .LEHB4-.LFB2835
	.uleb128 .LEHE4-.LEHB4
	.uleb128 0
	.uleb128 0
.LLSDACSE2835:
	.text
	.size	_ZN12_GLOBAL__N_112decode_sliceERKNS_6FormatERK9SchConfigiRKSt6vectorIhSaIhEEmiPS6_IiSaIiEEPS6_I9BlockInfoSaISE_EEPS6_I11SchDecTraceSaISI_EERNS_11DecodeFlagsE, .-_ZN12_GLOBAL__N_112decode_sliceERKNS_6FormatERK9SchConfigiRKSt6vectorIhSaIhEEmiPS6_IiSaIiEEPS6_I9BlockInfoSaISE_EEPS6_I11SchDecTraceSaISI_EERNS_11DecodeFlagsE
	.align 2
	.type	_ZZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_ENKUliE_clEi, @function
_ZZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_ENKUliE_clEi:
.LFB2876:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA2876
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	movq	%rsp, %rbp
	.cfi_def_cfa_register 6
	pushq	%r15
	pushq	%r14
	pushq	%r13
	pushq	%r12
	pushq	%rbx
	subq	$120, %rsp
	.cfi_offset 15, -24
	.cfi_offset 14, -32
	.cfi_offset 13, -40
	.cfi_offset 12, -48
	.cfi_offset 3, -56
	movq	%rdi, %r12
	movl	%esi, %r13d
	movq	(%rdi), %rbx
	movl	%esi, %eax
	cltd
	idivl	(%rbx)
	movl	%edx, %r15d
	movl	%eax, -140(%rbp)
	movq	8(%rdi), %rdi
	movl	%edx, %esi
.LEHB5:
	call	_Z15sch_slice_widthRK9SchConfigi@PLT
.LEHE5:
	movl	%eax, -144(%rbp)
	movq	$0, -128(%rbp)
	movq	$0, -120(%rbp)
	movq	$0, -112(%rbp)
	movq	$0, -104(%rbp)
	movq	$0, -96(%rbp)
	movq	$0, -88(%rbp)
	movq	$0, -80(%rbp)
	movq	$0, -72(%rbp)
	movq	$0, -64(%rbp)
	leaq	-128(%rbp), %rbx
	leaq	-56(%rbp), %rcx
	movq	%rcx, -136(%rbp)
	movslq	%eax, %r14
	jmp	.L804
.L825:
	addq	$24, %rbx
	movq	-136(%rbp), %rax
	cmpq	%rax, %rbx
	je	.L824
.L804:
	movl	$0, -52(%rbp)
	leaq	-52(%rbp), %rdx
	movq	8(%r12), %rax
	movslq	12(%rax), %rsi
	imulq	%r14, %rsi
	movq	%rbx, %rdi
.LEHB6:
	call	_ZNSt6vectorIiSaIiEE14_M_fill_assignEmRKi@PLT
	jmp	.L825
.L824:
	movslq	%r13d, %rax
	movq	64(%r12), %rdx
	movq	(%rdx), %rdx
	leaq	(%rdx,%rax,2), %r9
	movq	48(%r12), %rdx
	movq	(%rdx), %rdi
	testq	%rdi, %rdi
	je	.L805
	movq	56(%r12), %rcx
	leaq	(%rax,%rax,2), %rdx
	movq	(%rcx), %rcx
	leaq	(%rcx,%rdx,8), %rdi
.L805:
	movq	32(%r12), %rdx
	movq	(%rdx), %rdx
	testq	%rdx, %rdx
	je	.L806
	movq	40(%r12), %rcx
	leaq	(%rax,%rax,2), %rdx
	movq	(%rcx), %rcx
	leaq	(%rcx,%rdx,8), %rdx
.L806:
	movq	16(%r12), %r10
	movslq	116(%r10), %r8
	movq	24(%r12), %rcx
	movq	8(%r12), %rsi
	pushq	%r9
	pushq	%rdi
	pushq	%rdx
	leaq	-128(%rbp), %rdx
	pushq	%rdx
	movl	%r13d, %r9d
	imulq	%rax, %r8
	movl	-144(%rbp), %edx
	movq	%r10, %rdi
	.cfi_escape 0x2e,0x20
	call	_ZN12_GLOBAL__N_112decode_sliceERKNS_6FormatERK9SchConfigiRKSt6vectorIhSaIhEEmiPS6_IiSaIiEEPS6_I9BlockInfoSaISE_EEPS6_I11SchDecTraceSaISI_EERNS_11DecodeFlagsE
	addq	$32, %rsp
	movq	8(%r12), %rax
	movq	$0, -152(%rbp)
	movl	$0, %r13d
	movslq	%r15d, %r15
	cmpl	$0, 12(%rax)
	jg	.L807
.L808:
	leaq	-56(%rbp), %rbx
	leaq	-128(%rbp), %rax
	movq	%rax, %r15
	jmp	.L813
.L826:
	movl	%eax, %ecx
	movq	8(%r12), %rdx
	movq	72(%r12), %rsi
	movl	-140(%rbp), %eax
	imull	12(%rdx), %eax
	addl	%r13d, %eax
	cltq
	movslq	(%rdx), %rdi
	imulq	%rdi, %rax
	movslq	8(%rdx), %rdx
	imulq	%r15, %rdx
	movq	-136(%rbp), %rdi
	addq	%rdi, %rax
	addq	%rdx, %rax
	movq	(%rsi), %rdx
	movl	%ecx, (%rdx,%rax,4)
	addq	$1, %rdi
	movq	%rdi, -136(%rbp)
	addq	$4, %rbx
	cmpq	%rdi, %r14
	je	.L811
.L809:
	movq	8(%r12), %rax
	movl	16(%rax), %ecx
	movq	-80(%rbp), %rax
	movl	(%rax,%rbx), %edx
	movq	-104(%rbp), %rax
	movl	(%rax,%rbx), %esi
	movq	-128(%rbp), %rax
	movl	(%rax,%rbx), %edi
	.cfi_escape 0x2e,0
	call	_Z12ycocg_to_rgbiiii@PLT
.LEHE6:
	jmp	.L826
.L811:
	addl	$1, %r13d
	addq	%r14, -152(%rbp)
	movq	8(%r12), %rax
	cmpl	%r13d, 12(%rax)
	jle	.L808
.L807:
	movq	-152(%rbp), %rax
	leaq	0(,%rax,4), %rbx
	movq	$0, -136(%rbp)
	cmpl	$0, -144(%rbp)
	jg	.L809
	jmp	.L811
.L812:
	cmpq	%r15, %rbx
	je	.L827
.L813:
	subq	$24, %rbx
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L812
	movq	16(%rbx), %rsi
	subq	%rdi, %rsi
	call	_ZdlPvm@PLT
	jmp	.L812
.L816:
	movq	%rax, %rbx
	leaq	-128(%rbp), %r15
	leaq	-80(%rbp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	leaq	-104(%rbp), %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	movq	%r15, %rdi
	call	_ZNSt12_Vector_baseIiSaIiEED2Ev@PLT
	movq	%rbx, %rdi
.LEHB7:
	call	_Unwind_Resume@PLT
.LEHE7:
.L827:
	leaq	-40(%rbp), %rsp
	popq	%rbx
	popq	%r12
	popq	%r13
	popq	%r14
	popq	%r15
	popq	%rbp
	.cfi_def_cfa 7, 8
	ret
	.cfi_endproc
.LFE2876:
	.section	.gcc_except_table
.LLSDA2876:
	.byte	0xff
	.byte	0xff
	.byte	0x1
	.uleb128 .LLSDACSE2876-.LLSDACSB2876
.LLSDACSB2876:
	.uleb128 .LEHB5-.LFB2876
	.uleb128 .LEHE5-.LEHB5
	.uleb128 0
	.uleb128 0
	.uleb128 .LEHB6-.LFB2876
	.uleb128 .LEHE6-.LEHB6
	.uleb128 .L816-.LFB2876
	.uleb128 0
	.uleb128 .LEHB7-.LFB2876
	.uleb128 .LEHE7-.LEHB7
	.uleb128 0
	.uleb128 0
.LLSDACSE2876:
	.text
	.size	_ZZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_ENKUliE_clEi, .-_ZZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_ENKUliE_clEi
	.align 2
	.type	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEE6_M_runEv, @function
_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEE6_M_runEv:
.LFB4956:
	.cfi_startproc
	.cfi_personality 0x9b,DW.ref.__gxx_personality_v0
	.cfi_lsda 0x1b,.LLSDA4956
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$16, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movq	16(%rdi), %rax
	movl	$1, %edx
	lock xaddl	%edx, (%rax)
	movl	%edx, %esi
	movq	24(%rdi), %rax
	cmpl	(%rax), %edx
	jl	.L830
.L828:
	addq	$16, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L837:
	.cfi_restore_state
	movq	16(%rbx), %rax
	movl	$1, %edx
	lock xaddl	%edx, (%rax)
	movl	%edx, %esi
	movq	24(%rbx), %rax
	cmpl	(%rax), %edx
	jge	.L828
.L830:
	movq	32(%rbx), %rdi
.LEHB8:
	call	_ZZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS2_IjSaIjEEPS2_I9BlockInfoSaISA_EEPS2_I11SchDecTraceSaISE_EEPbSI_ENKUliE_clEi
.LEHE8:
	jmp	.L837
.L834:
	movq	%rax, %rdi
	call	__cxa_begin_catch@PLT
	movq	%rsp, %rdi
	call	_ZSt17current_exceptionv@PLT
	movq	40(%rbx), %rax
	movslq	8(%rbx), %rdx
	movq	(%rax), %rax
	leaq	(%rax,%rdx,8), %rdx
	movq	(%rsp), %rcx
	movq	$0, (%rsp)
	movq	(%rdx), %rax
	movq	%rax, 8(%rsp)
	movq	%rcx, (%rdx)
	testq	%rax, %rax
	je	.L832
	leaq	8(%rsp), %rdi
	call	_ZNSt15__exception_ptr13exception_ptr10_M_releaseEv@PLT
.L832:
	cmpq	$0, (%rsp)
	je	.L833
	movq	%rsp, %rdi
	call	_ZNSt15__exception_ptr13exception_ptr10_M_releaseEv@PLT
.L833:
.LEHB9:
	call	__cxa_end_catch@PLT
.LEHE9:
	jmp	.L828
	.cfi_endproc
.LFE4956:
	.section	.gcc_except_table
	.align 4
.LLSDA4956:
	.byte	0xff
	.byte	0x9b
	.uleb128 .LLSDATT4956-.LLSDATTD4956
.LLSDATTD4956:
	.byte	0x1
	.uleb128 .LLSDACSE4956-.LLSDACSB4956
.LLSDACSB4956:
	.uleb128 .LEHB8-.LFB4956
	.uleb128 .LEHE8-.LEHB8
	.uleb128 .L834-.LFB4956
	.uleb128 0x1
	.uleb128 .LEHB9-.LFB4956
	.uleb128 .LEHE9-.LEHB9
	.uleb128 0
	.uleb128 0
.LLSDACSE4956:
	.byte	0x1
	.byte	0
	.align 4
	.long	0

.LLSDATT4956:
	.text
	.size	_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEE6_M_runEv, .-_ZNSt6thread11_State_implINS_8_InvokerISt5tupleIJZN12_GLOBAL__N_110run_slicesIZ16sch_decode_traceRK9SchConfigRKSt6vectorIhSaIhEERS8_IjSaIjEEPS8_I9BlockInfoSaISG_EEPS8_I11SchDecTraceSaISK_EEPbSO_EUliE_EEvS7_iT_EUlvE_EEEEE6_M_runEv
	.section	.rodata._ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag.str1.1,"aMS",@progbits,1
.LC14:
	.string	"vector::_M_range_insert"
	.section	.text._ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag,"axG",@progbits,_ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag,comdat
	.align 2
	.weak	_ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag
	.type	_ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag, @function
_ZNSt6vectorI9BlockInfoSaIS0_EE15_M_range_insertIN9__gnu_cxx17__normal_iteratorIPS0_S2_EEEEvS7_T_S8_St20forward_iterator_tag:
.LFB3910:
	.cfi_startproc
	cmpq	%rdx, %rcx
	je	.L867
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movq	%rdi, %rbx
	movq	%rsi, %r12
	movq	%rdx, %rbp
	movq	%rcx, %r13
	subq	%rdx, %r13
	movq	%r13, %rdx
	sarq	$2, %rdx
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rdx
	movq	%rdx, 8(%rsp)
	movq	8(%rdi), %r14
	movq	16(%rdi), %rax
	subq	%r14, %rax
	cmpq	%r13, %rax
	jb	.L840
	movq	%r14, %r15
	subq	%rsi, %r15
	cmpq	%r15, %r13
	jnb	.L841
	movq	%r14, %r15
	subq	%r13, %r15
	cmpq	$148, %r13
	jle	.L842
	movq	%r13, %rdx
	movq	%r15, %rsi
	movq	%r14, %rdi
	call	memmove@PLT
.L843:
	addq	%r13, 8(%rbx)
	movq	%r15, %rdx
	subq	%r12, %rdx
	cmpq	$148, %rdx
	jle	.L844
	movq	%r14, %rdi
	subq	%rdx, %rdi
	movq	%r12, %rsi
	call	memmove@PLT
.L845:
	cmpq	$148, %r13
	jle	.L846
	movq	%r13, %rdx
	movq	%rbp, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	jmp	.L838
.L842:
	jne	.L843
	movdqu	(%r15), %xmm0
	movups	%xmm0, (%r14)
	movdqu	16(%r15), %xmm1
	movups	%xmm1, 16(%r14)
	movdqu	32(%r15), %xmm2
	movups	%xmm2, 32(%r14)
	movdqu	48(%r15), %xmm3
	movups	%xmm3, 48(%r14)
	movdqu	64(%r15), %xmm4
	movups	%xmm4, 64(%r14)
	movdqu	80(%r15), %xmm5
	movups	%xmm5, 80(%r14)
	movdqu	96(%r15), %xmm6
	movups	%xmm6, 96(%r14)
	movdqu	112(%r15), %xmm7
	movups	%xmm7, 112(%r14)
	movdqu	128(%r15), %xmm0
	movups	%xmm0, 128(%r14)
	movl	144(%r15), %eax
	movl	%eax, 144(%r14)
	jmp	.L843
.L844:
	jne	.L845
	movdqu	(%r12), %xmm1
	movups	%xmm1, -148(%r14)
	movdqu	16(%r12), %xmm2
	movups	%xmm2, -132(%r14)
	movdqu	32(%r12), %xmm3
	movups	%xmm3, -116(%r14)
	movdqu	48(%r12), %xmm4
	movups	%xmm4, -100(%r14)
	movdqu	64(%r12), %xmm5
	movups	%xmm5, -84(%r14)
	movdqu	80(%r12), %xmm6
	movups	%xmm6, -68(%r14)
	movdqu	96(%r12), %xmm7
	movups	%xmm7, -52(%r14)
	movdqu	112(%r12), %xmm0
	movups	%xmm0, -36(%r14)
	movdqu	128(%r12), %xmm1
	movups	%xmm1, -20(%r14)
	movl	144(%r12), %eax
	movl	%eax, -4(%r14)
	jmp	.L845
.L846:
	jne	.L838
	movdqu	0(%rbp), %xmm2
	movups	%xmm2, (%r12)
	movdqu	16(%rbp), %xmm3
	movups	%xmm3, 16(%r12)
	movdqu	32(%rbp), %xmm4
	movups	%xmm4, 32(%r12)
	movdqu	48(%rbp), %xmm5
	movups	%xmm5, 48(%r12)
	movdqu	64(%rbp), %xmm6
	movups	%xmm6, 64(%r12)
	movdqu	80(%rbp), %xmm7
	movups	%xmm7, 80(%r12)
	movdqu	96(%rbp), %xmm0
	movups	%xmm0, 96(%r12)
	movdqu	112(%rbp), %xmm1
	movups	%xmm1, 112(%r12)
	movdqu	128(%rbp), %xmm2
	movups	%xmm2, 128(%r12)
	movl	144(%rbp), %eax
	movl	%eax, 144(%r12)
	jmp	.L838
.L841:
	leaq	0(%rbp,%r15), %rsi
	subq	%rsi, %rcx
	movq	%rcx, %rdx
	cmpq	$148, %rcx
	jle	.L847
	movq	%r14, %rdi
	call	memmove@PLT
.L848:
	movq	%r15, %rdx
	sarq	$2, %rdx
	movabsq	$1495681951922396077, %rax
	imulq	%rax, %rdx
	movq	8(%rsp), %rax
	subq	%rdx, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,4), %rdx
	movq	8(%rbx), %rax
	leaq	(%rax,%rdx,4), %rdi
	movq	%rdi, 8(%rbx)
	cmpq	$148, %r15
	jle	.L849
	movq	%r15, %rdx
	movq	%r12, %rsi
	call	memmove@PLT
	addq	%r15, 8(%rbx)
	movq	%r15, %rdx
	movq	%rbp, %rsi
	movq	%r12, %rdi
	call	memmove@PLT
	jmp	.L838
.L847:
	jne	.L848
	movdqu	(%rsi), %xmm3
	movups	%xmm3, (%r14)
	movdqu	16(%rsi), %xmm4
	movups	%xmm4, 16(%r14)
	movdqu	32(%rsi), %xmm5
	movups	%xmm5, 32(%r14)
	movdqu	48(%rsi), %xmm6
	movups	%xmm6, 48(%r14)
	movdqu	64(%rsi), %xmm7
	movups	%xmm7, 64(%r14)
	movdqu	80(%rsi), %xmm0
	movups	%xmm0, 80(%r14)
	movdqu	96(%rsi), %xmm1
	movups	%xmm1, 96(%r14)
	movdqu	112(%rsi), %xmm2
	movups	%xmm2, 112(%r14)
	movdqu	128(%rsi), %xmm3
	movups	%xmm3, 128(%r14)
	movl	144(%rsi), %eax
	movl	%eax, 144(%r14)
	jmp	.L848
.L849:
	je	.L870
	addq	%r15, 8(%rbx)
	jmp	.L838
.L870:
	movdqu	(%r12), %xmm4
	movups	%xmm4, (%rdi)
	movdqu	16(%r12), %xmm5
	movups	%xmm5, 16(%rdi)
	movdqu	32(%r12), %xmm6
	movups	%xmm6, 32(%rdi)
	movdqu	48(%r12), %xmm7
	movups	%xmm7, 48(%rdi)
	movdqu	64(%r12), %xmm0
	movups	%xmm0, 64(%rdi)
	movdqu	80(%r12), %xmm1
	movups	%xmm1, 80(%rdi)
	movdqu	96(%r12), %xmm2
	movups	%xmm2, 96(%rdi)
	movdqu	112(%r12), %xmm3
	movups	%xmm3, 112(%rdi)
	movdqu	128(%r12), %xmm4
	movups	%xmm4, 128(%rdi)
	movl	144(%r12), %eax
	movl	%eax, 144(%rdi)
	addq	%r15, 8(%rbx)
	movdqu	0(%rbp), %xmm5
	movups	%xmm5, (%r12)
	movdqu	16(%rbp), %xmm6
	movups	%xmm6, 16(%r12)
	movdqu	32(%rbp), %xmm7
	movups	%xmm7, 32(%r12)
	movdqu	48(%rbp), %xmm0
	movups	%xmm0, 48(%r12)
	movdqu	64(%rbp), %xmm1
	movups	%xmm1, 64(%r12)
	movdqu	80(%rbp), %xmm2
	movups	%xmm2, 80(%r12)
	movdqu	96(%rbp), %xmm3
	movups	%xmm3, 96(%r12)
	movdqu	112(%rbp), %xmm4
	movups	%xmm4, 112(%r12)
	movdqu	128(%rbp), %xmm5
	movups	%xmm5, 128(%r12)
	movl	144(%rbp), %eax
	movl	%eax, 144(%r12)
	jmp	.L838
.L840:
	movq	(%rdi), %r15
	movq	%r14, %rsi
	subq	%r15, %rsi
	movq	%rsi, %rax
	sarq	$2, %rax
	movabsq	$1495681951922396077, %rcx
	imul